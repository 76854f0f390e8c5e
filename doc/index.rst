==========
Bayburt-HN
==========

Bayburt-HN is the directory home node of one slice of a 64-core coherent mesh,
with a snoop filter and conflict detection for hardware transactional memory.
It is described in the documents below.

========================================= ==============================================
Document                                  Content
========================================= ==============================================
Bayburt-HN Interface Specification        ports, messages, coherence, transactions,
                                          registers and performance targets
Bayburt-HN Microarchitecture              units, pipeline, data path, arrays, budgets,
                                          checkers, proofs and coverage
Bayburt-HN Design Review                  cases worked through the architecture and the
                                          changes they caused
========================================= ==============================================
