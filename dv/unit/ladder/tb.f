../../../rtl/pkg/qlb_pkg.sv
../../../rtl/common/qlb_ram_1r1w.sv
../../../rtl/units/qlb_ladder_side.sv
../../../rtl/units/qlb_ladder.sv
tb_qlb_ladder.sv
