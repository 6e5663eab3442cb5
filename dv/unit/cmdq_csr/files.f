-f rtl/common/common.f
-f rtl/csr/csr.f
dv/common/wgx_axil_host.sv
dv/unit/cmdq_csr/tb_engine_stub.sv
dv/unit/cmdq_csr/tb_cmdq_csr.sv
