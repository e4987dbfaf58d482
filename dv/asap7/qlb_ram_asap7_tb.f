../../rtl/asap7/qlb_ram_asap7.sv
fakeregfile_128x64.sv
qlb_ram_asap7_check.sv
qlb_ram_asap7_tb.sv
