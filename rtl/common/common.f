rtl/common/wgx_pkg.sv
rtl/common/wgx_fifo.sv
rtl/common/wgx_ram_sp.sv
rtl/common/wgx_ram_1r1w.sv
rtl/common/wgx_csa_tree.sv
rtl/common/wgx_add_fast.sv
rtl/common/wgx_booth_mul.sv
rtl/common/wgx_add_clip.sv
