-f rtl/common/common.f
rtl/top/wgx_gate_qual.sv
dv/unit/tb_unit_pkg.sv
dv/unit/tb_unit_clock.sv
dv/unit/gate_qual/tb_gate_qual.sv
