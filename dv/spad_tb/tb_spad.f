// ==============================================================================
// tb_spad.f : SPAD top-level testbench sources
// ==============================================================================

-f dv/common/tb_common.f
+incdir+dv/spad_tb
dv/spad_tb/tb_spad_pkg.sv
dv/spad_tb/chk/tb_spad_bank_chk.sv
dv/spad_tb/chk/tb_spad_credit_chk.sv
dv/spad_tb/chk/tb_spad_order_chk.sv
dv/spad_tb/chk/tb_spad_event_chk.sv
dv/spad_tb/chk/tb_spad_bind.sv
dv/spad_tb/tb_spad_raw_mon.sv
dv/spad_tb/tb_spad_beats.sv
dv/spad_tb/tb_spad_stim.sv
dv/spad_tb/tb_spad.sv
