pkg/qlb_pkg.sv
common/qlb_fifo.sv
common/qlb_ram_1r1w.sv
units/qlb_ingress.sv
units/qlb_order_table.sv
units/qlb_ladder.sv
units/qlb_best.sv
units/qlb_mid_log.sv
units/qlb_sched.sv
units/qlb_delta.sv
units/qlb_cfg.sv
top/qlb_top.sv
