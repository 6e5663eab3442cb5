[options]
mode bmc
depth 120

[engines]
abc bmc3

[script]
read_slang wgx_pkg.sv wgx_ram_1r1w_model.sv wgx_csa_tree.sv wgx_add_fast.sv wgx_booth_mul.sv wgx_det_levels.sv wgx_det_acs.sv wgx_det_trace.sv wgx_det_engine.sv wgx_det_sched.sv wgx_detector.sv wgx_det_formal.sv --top wgx_det_formal
# The arithmetic library, the metric bounds of the ACS and the table check
# have proofs of their own (arith, det_acs, det_table), so those checks are
# dropped here. The table check rests on the start of a window on an idle
# engine, which this proof checks. The metric datapath and the table
# registers are then left without observers and drop out.
chformal -remove t:$check a:src=*wgx_booth_mul.sv* %i
chformal -remove t:$check a:src=*wgx_add_fast.sv* %i
chformal -remove t:$check a:src=*wgx_csa_tree.sv* %i
chformal -remove t:$check a:src=*wgx_det_acs.sv* %i
chformal -remove t:$check c:*table_stable %i
prep -flatten -top wgx_det_formal
opt_clean

[files]
rtl/common/wgx_pkg.sv
dv/formal/detector/wgx_ram_1r1w_model.sv
rtl/common/wgx_csa_tree.sv
rtl/common/wgx_add_fast.sv
rtl/common/wgx_booth_mul.sv
rtl/detector/wgx_det_levels.sv
rtl/detector/wgx_det_acs.sv
rtl/detector/wgx_det_trace.sv
rtl/detector/wgx_det_engine.sv
rtl/detector/wgx_det_sched.sv
rtl/detector/wgx_detector.sv
dv/formal/detector/wgx_det_formal.sv
