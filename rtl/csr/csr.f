rtl/csr/wgx_csr_setup.sv
rtl/csr/wgx_csr.sv
rtl/csr/wgx_cmd_queue.sv
rtl/csr/wgx_cmd_check.sv
rtl/csr/wgx_cmd_record.sv
rtl/csr/wgx_cmd_handshake.sv
rtl/csr/wgx_cmd_engine.sv
rtl/csr/wgx_cmd_primary.sv
rtl/csr/wgx_cmd_ctrl.sv
rtl/csr/wgx_cmd_ctx_queue.sv
