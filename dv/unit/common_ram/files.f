-f rtl/common/common.f
dv/macros/fakeram7_256x256.sv
dv/macros/fakeregfile_128x64.sv
dv/unit/tb_unit_pkg.sv
dv/unit/common_ram/tb_common_ram.sv
