-f rtl/common/common.f
dv/unit/tb_unit_pkg.sv
dv/unit/common_fifo/tb_common_fifo.sv
