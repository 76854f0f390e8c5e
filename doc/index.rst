==========
Bayburt-HN
==========

Bayburt-HN is a directory home node for one slice of a 64-core coherent mesh,
with a snoop filter and conflict detection for hardware transactional memory.

.. toctree::
   :maxdepth: 2

   interface
   architecture
   design_review
