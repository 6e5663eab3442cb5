# ---------------------------------------------------------------------------
# repack.sby  Sample order and conservation proofs of the repacker
# ---------------------------------------------------------------------------
# The bmc task is not split by property. In trial runs with the lane checks
# or the pass check alone, ABC bmc3 took two to nine times as long as the
# whole task to reach the same step. Yices 2, Bitwuzla, btormc and bmc3 with
# CaDiCaL were not faster than bmc3 on the whole task either.

[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 30
prove: mode prove

[engines]
bmc: abc bmc3
prove: abc pdr

[script]
read_slang --top wgx_repack_formal -G LANES=4 wgx_pkg.sv wgx_repack.sv wgx_repack_formal.sv
prep -top wgx_repack_formal

[files]
rtl/common/wgx_pkg.sv
rtl/repack/wgx_repack.sv
dv/formal/repack/wgx_repack_formal.sv
