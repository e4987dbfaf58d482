qlb_tb_pkg.sv
qlb_tb_feed.sv
qlb_tb_host.sv
qlb_tb_consumer.sv
qlb_tb_lvl_check.sv
qlb_tb_dlt_check.sv
qlb_tb.sv
qlb_tb_cover.sv
../../formal/qlb_fv_level.sv qlb_tb_bind_level.sv
-y ../../formal qlb_tb_bind_best_commit.sv
-y ../../formal qlb_tb_bind_delta.sv
