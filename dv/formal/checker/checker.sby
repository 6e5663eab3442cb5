# PRBS7 checker proofs, bounded to 14 cycles from reset. Within that depth
# the clean stream reaches the first checked bit at position n + verify_len
# for every data lane offset and valid pattern.
[tasks]
clean
zeros

[options]
mode bmc
depth 14

[engines]
smtbmc yices

[script]
clean: read_slang -G ZEROS=0 --top wgx_checker_formal wgx_pkg.sv wgx_chk_pkg.sv wgx_chk_prbs.sv wgx_chk_user.sv wgx_chk_refbuf.sv wgx_chk_align.sv wgx_chk_lock.sv wgx_checker.sv wgx_checker_formal.sv
zeros: read_slang -G ZEROS=1 --top wgx_checker_formal wgx_pkg.sv wgx_chk_pkg.sv wgx_chk_prbs.sv wgx_chk_user.sv wgx_chk_refbuf.sv wgx_chk_align.sv wgx_chk_lock.sv wgx_checker.sv wgx_checker_formal.sv
prep -top wgx_checker_formal

[files]
rtl/common/wgx_pkg.sv
rtl/checker/wgx_chk_pkg.sv
rtl/checker/wgx_chk_prbs.sv
rtl/checker/wgx_chk_user.sv
rtl/checker/wgx_chk_refbuf.sv
rtl/checker/wgx_chk_align.sv
rtl/checker/wgx_chk_lock.sv
rtl/checker/wgx_checker.sv
dv/formal/checker/wgx_checker_formal.sv
