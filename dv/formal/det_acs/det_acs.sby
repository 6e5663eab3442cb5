# ---------------------------------------------------------------------------
# det_acs.sby  Metric bound proof of the NP add-compare-select
# ---------------------------------------------------------------------------

[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 6

[engines]
bmc: smtbmc bitwuzla

[script]
read_slang --top wgx_det_acs_formal wgx_csa_tree.sv wgx_add_fast.sv wgx_det_acs.sv wgx_det_acs_formal.sv
# The adders have their own proof.
chformal -remove t:$check a:src=*wgx_add_fast.sv* %i
chformal -remove t:$check a:src=*wgx_csa_tree.sv* %i
prep -top wgx_det_acs_formal

[files]
rtl/common/wgx_csa_tree.sv
rtl/common/wgx_add_fast.sv
rtl/detector/wgx_det_acs.sv
dv/formal/det_acs/wgx_det_acs_formal.sv
