-f rtl/wgx_dsa.f
dv/macros/fakeram7_256x256.sv
dv/macros/fakeregfile_128x64.sv
dv/common/wgx_axil_host.sv
dv/tb/tb_pkg.sv
dv/tb/tb_cover.sv
dv/tb/tb_axi_mem.sv
dv/tb/tb.sv
