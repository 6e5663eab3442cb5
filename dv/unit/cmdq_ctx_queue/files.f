-f rtl/common/common.f
-f rtl/csr/csr.f
dv/unit/tb_unit_pkg.sv
dv/unit/tb_unit_clock.sv
dv/unit/cmdq_ctx_queue/tb_cmdq_ctx_queue.sv
