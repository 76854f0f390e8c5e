// ============================================================================
// front.f : ingress, egress and register testbench sources
// ============================================================================
+incdir+rtl/include
rtl/bhn_fifo.v
rtl/bhn_patrol.v
rtl/bhn_maint.v
rtl/bhn_ingress.v
rtl/bhn_egress.v
rtl/bhn_regs.v
rtl/checkers/bhn_fifo_chk.sv
rtl/checkers/bhn_ingress_chk.sv
rtl/checkers/bhn_egress_chk.sv
rtl/checkers/bhn_regs_chk.sv
rtl/checkers/bhn_maint_chk.sv
rtl/checkers/bhn_patrol_chk.sv
dv/unit/front/tb_front.sv
