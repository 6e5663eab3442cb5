rtl/top/wgx_gate_qual.sv
rtl/top/wgx_dsa.sv
