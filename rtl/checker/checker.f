rtl/checker/wgx_sync.sv
rtl/checker/wgx_chk_pkg.sv
rtl/checker/wgx_chk_prbs.sv
rtl/checker/wgx_chk_user.sv
rtl/checker/wgx_chk_refbuf.sv
rtl/checker/wgx_chk_align.sv
rtl/checker/wgx_chk_lock.sv
rtl/checker/wgx_checker.sv
