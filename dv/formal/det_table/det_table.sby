# ---------------------------------------------------------------------------
# det_table.sby  Table stability proof of one detector engine
# ---------------------------------------------------------------------------

[tasks]
prove

[options]
prove: mode prove
prove: depth 3

[engines]
prove: smtbmc bitwuzla

[script]
read_slang wgx_pkg.sv wgx_ram_1r1w_model.sv wgx_csa_tree.sv wgx_add_fast.sv wgx_booth_mul.sv wgx_det_acs.sv wgx_det_trace.sv wgx_det_engine.sv wgx_det_engine_formal.sv --top wgx_det_engine_formal
# Only table_stable is kept. The datapath, the ACS and the trace feed neither
# the table registers nor the busy flag, so they drop out of the model.
chformal -assert -remove t:$check c:*table_stable %d
prep -flatten -top wgx_det_engine_formal
opt_clean

[files]
rtl/common/wgx_pkg.sv
dv/formal/detector/wgx_ram_1r1w_model.sv
rtl/common/wgx_csa_tree.sv
rtl/common/wgx_add_fast.sv
rtl/common/wgx_booth_mul.sv
rtl/detector/wgx_det_acs.sv
rtl/detector/wgx_det_trace.sv
rtl/detector/wgx_det_engine.sv
dv/formal/det_table/wgx_det_engine_formal.sv
