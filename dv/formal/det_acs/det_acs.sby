# ---------------------------------------------------------------------------
# det_acs.sby  Metric bound proof of the NP add-compare-select
# ---------------------------------------------------------------------------
# The lemmas of the harness are split over the tasks, each of which checks
# its own and takes the others as given in the previous cycle. Bitwuzla did
# not finish the induction step with all lemmas in one task in 10 minutes.

[tasks]
acs
state_a
state_b
state_c
state_d
pair_a
pair_b
half
step_a
step_b

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
acs: read_slang --top wgx_det_acs_formal -G FIRST=22 -G LAST=22 wgx_csa_tree.sv wgx_add_fast.sv wgx_det_acs.sv wgx_det_acs_formal.sv
state_a: read_slang --top wgx_det_acs_formal -G FIRST=0 -G LAST=1 wgx_csa_tree.sv wgx_add_fast.sv wgx_det_acs.sv wgx_det_acs_formal.sv
state_b: read_slang --top wgx_det_acs_formal -G FIRST=2 -G LAST=3 wgx_csa_tree.sv wgx_add_fast.sv wgx_det_acs.sv wgx_det_acs_formal.sv
state_c: read_slang --top wgx_det_acs_formal -G FIRST=4 -G LAST=5 wgx_csa_tree.sv wgx_add_fast.sv wgx_det_acs.sv wgx_det_acs_formal.sv
state_d: read_slang --top wgx_det_acs_formal -G FIRST=6 -G LAST=7 wgx_csa_tree.sv wgx_add_fast.sv wgx_det_acs.sv wgx_det_acs_formal.sv
pair_a: read_slang --top wgx_det_acs_formal -G FIRST=8 -G LAST=9 wgx_csa_tree.sv wgx_add_fast.sv wgx_det_acs.sv wgx_det_acs_formal.sv
pair_b: read_slang --top wgx_det_acs_formal -G FIRST=10 -G LAST=11 wgx_csa_tree.sv wgx_add_fast.sv wgx_det_acs.sv wgx_det_acs_formal.sv
half: read_slang --top wgx_det_acs_formal -G FIRST=12 -G LAST=13 wgx_csa_tree.sv wgx_add_fast.sv wgx_det_acs.sv wgx_det_acs_formal.sv
step_a: read_slang --top wgx_det_acs_formal -G FIRST=14 -G LAST=17 wgx_csa_tree.sv wgx_add_fast.sv wgx_det_acs.sv wgx_det_acs_formal.sv
step_b: read_slang --top wgx_det_acs_formal -G FIRST=18 -G LAST=21 wgx_csa_tree.sv wgx_add_fast.sv wgx_det_acs.sv wgx_det_acs_formal.sv
# The adders have their own proof.
chformal -remove t:$check a:src=*wgx_add_fast.sv* %i
chformal -remove t:$check a:src=*wgx_csa_tree.sv* %i
state_a: chformal -remove t:$check a:src=*wgx_det_acs.sv* %i
state_b: chformal -remove t:$check a:src=*wgx_det_acs.sv* %i
state_c: chformal -remove t:$check a:src=*wgx_det_acs.sv* %i
state_d: chformal -remove t:$check a:src=*wgx_det_acs.sv* %i
pair_a: chformal -remove t:$check a:src=*wgx_det_acs.sv* %i
pair_b: chformal -remove t:$check a:src=*wgx_det_acs.sv* %i
half: chformal -remove t:$check a:src=*wgx_det_acs.sv* %i
step_a: chformal -remove t:$check a:src=*wgx_det_acs.sv* %i
step_b: chformal -remove t:$check a:src=*wgx_det_acs.sv* %i
prep -top wgx_det_acs_formal

[files]
rtl/common/wgx_csa_tree.sv
rtl/common/wgx_add_fast.sv
rtl/detector/wgx_det_acs.sv
dv/formal/det_acs/wgx_det_acs_formal.sv
