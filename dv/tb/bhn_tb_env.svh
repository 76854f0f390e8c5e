// ============================================================================
// bhn_tb_env.svh : testbench environment holding every model
// ============================================================================

// Lint follows class members only inside their own class, so members
// set or read through handles are reported as unused or undriven, and so are
// the flit fields a function leaves alone. Constructor arguments take the
// names of the members they set. Class files are named for the testbench.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off VARHIDDEN */
/* verilator lint_off DECLFILENAME */

class bhn_env;
  bhn_cfg     cfg;
  bhn_rng     rng;
  bhn_sb      sb;
  bhn_mesh    mesh;
  bhn_axi_mem mem;
  bhn_dma     dma;
  bhn_core    cores[];
  longint     now;

  function new(bhn_cfg cfg, bit [63:0] seed);
    this.cfg = cfg;
    rng      = new(seed);
    sb       = new(cfg, rng);
    mesh     = new(cfg, rng, sb);
    mem      = new(cfg, rng, sb);
    dma      = new(cfg, sb, mem, seed);
    cores    = new[cfg.num_cores];
    foreach (cores[i]) begin
      cores[i]      = new(i, cfg, sb, rng);
      cores[i].mesh = mesh;
    end
    mesh.cores = cores;
    mesh.mem   = mem;
    reset();
    sb.clear_counts();
    mem.clear_counts();
  endfunction

  // Every model but the memory image starts again with the slice
  function void reset();
    mesh.reset();
    mem.reset();
    dma.reset();
    foreach (cores[i]) cores[i].reset();
    sb.reset_holders();
    sb.reload(mem.img);
  endfunction

  function bit idle();
    if (!mesh.idle() || !mem.idle() || !dma.idle()) return 1'b0;
    foreach (cores[i]) if (!cores[i].idle()) return 1'b0;
    return 1'b1;
  endfunction

  // Idle except for live transactions that wait for the test
  function bit settled();
    if (!mesh.idle() || !mem.idle() || !dma.idle()) return 1'b0;
    foreach (cores[i]) if (!cores[i].settled()) return 1'b0;
    return 1'b1;
  endfunction

  function longint last_move();
    longint latest;
    latest = (mesh.last_move > mem.last_move) ? mesh.last_move : mem.last_move;
    return (dma.last_move > latest) ? dma.last_move : latest;
  endfunction

  // Push every line out of every cache
  function void flush_all();
    foreach (cores[i]) foreach (cores[i].st[l]) cores[i].push_op(OP_FLUSH, l);
  endfunction

  // Memory must equal the golden image once every cache is empty
  function void check_memory();
    foreach (sb.golden[l]) begin
      if (sb.no_check.exists(l) || mem.wr_err.exists(l)) continue;
      if (mem.read(l) !== sb.golden[l])
        sb.error($sformatf("memory line %h differs from the golden image", l));
    end
  endfunction

  // Queue depths of every model, for the watchdog message
  function string pending_text();
    string text;
    text = $sformatf(
        "mesh idle %0d mem idle %0d dma open %0d home lines %0d landed %0d rd %0d aw %0d w %0d b %0d",
        mesh.idle(), mem.idle(), dma.open, mesh.home_lines, mem.landed, mem.rd_q.size(),
        mem.aw_q.size(), mem.w_q.size(), mem.b_q.size());
    foreach (cores[i]) begin
      if (cores[i].idle()) continue;
      text = {text, $sformatf(
          "\n  core %0d: ops %0d pend %0d retry %0d snp %0d ack %0d tx %0d out %0d owed %0d held %0d",
          i, cores[i].op_q.size(), cores[i].pend.num(), cores[i].retry_q.size(),
          cores[i].snp_q.size(), cores[i].ack_q.size(), cores[i].tx.state, cores[i].tx.out,
          cores[i].tx.here_owed, cores[i].tx_held.size())};
      foreach (cores[i].pend[tag])
        text = {text, $sformatf(" [tag %0d %s %h retried %0d]", tag, op_name(cores[i].pend[tag].op),
                                cores[i].pend[tag].line, cores[i].pend[tag].retried)};
    end
    return text;
  endfunction
endclass
