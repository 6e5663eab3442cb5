rtl/histo/wgx_histo_lane.sv
rtl/histo/wgx_histo.sv
