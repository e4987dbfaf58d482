../../../rtl/pkg/qlb_pkg.sv
../../../rtl/common/qlb_ram_1r1w.sv
../../../rtl/units/qlb_ladder_pkg.sv
../../../rtl/units/qlb_ladder_side.sv
../../../rtl/units/qlb_ladder_rebuild.sv
../../../rtl/units/qlb_ladder_fold.sv
../../../rtl/units/qlb_ladder_slide.sv
../../../rtl/units/qlb_ladder_phase.sv
../../../rtl/units/qlb_ladder_snap.sv
../../../rtl/units/qlb_ladder_guard.sv
../../../rtl/units/qlb_ladder.sv
