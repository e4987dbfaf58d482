fh/qlb_fh_pkg.sv
common/qlb_fifo.sv
common/qlb_ram_1r1w.sv
fh/qlb_fh_line_check.sv
fh/qlb_fh_line_desc.sv
fh/qlb_fh_line.sv
fh/qlb_fh_arb.sv
fh/qlb_fh_recover.sv
fh/qlb_fh_reader.sv
fh/qlb_fh_decode.sv
fh/qlb_fh_cfg.sv
fh/qlb_fh_top.sv
