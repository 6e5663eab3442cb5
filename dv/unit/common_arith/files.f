-f rtl/common/common.f
dv/unit/common_arith/tb_common_arith.sv
