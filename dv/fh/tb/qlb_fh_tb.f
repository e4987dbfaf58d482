qlb_fh_tb_pkg.sv
qlb_fh_tb_line.sv
qlb_fh_tb_replay.sv
qlb_fh_tb_host.sv
qlb_fh_tb_consumer.sv
qlb_fh_tb_check.sv
qlb_fh_tb_assert.sv
qlb_fh_tb_measure.sv
qlb_fh_tb.sv
qlb_fh_tb_cover.sv
-y ../../../formal qlb_fh_tb_bind_arb.sv
-y ../../../formal ../../../formal/qlb_fv_fh_ring_pkg.sv qlb_fh_tb_bind_line.sv
