[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 1
prove: mode prove

[engines]
bmc: smtbmc
prove: abc pdr

[script]
read_slang --top wgx_avg_xbar_formal wgx_pkg.sv wgx_avg_gain_pkg.sv wgx_avg_pkg.sv wgx_avg_xbar.sv wgx_avg_xbar_formal.sv
prep -top wgx_avg_xbar_formal

[files]
rtl/common/wgx_pkg.sv
rtl/averager/wgx_avg_gain_pkg.sv
rtl/averager/wgx_avg_pkg.sv
rtl/averager/wgx_avg_xbar.sv
dv/formal/averager/wgx_avg_xbar_formal.sv
