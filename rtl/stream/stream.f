rtl/stream/wgx_stream.sv
