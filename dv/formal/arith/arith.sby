[tasks]
tree
adder
booth
clip

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
tree: read_slang --top wgx_csa_tree_formal wgx_csa_tree.sv wgx_csa_tree_formal.sv
tree: prep -top wgx_csa_tree_formal
adder: read_slang --top wgx_add_fast_formal wgx_add_fast.sv wgx_add_fast_formal.sv
adder: prep -top wgx_add_fast_formal
booth: read_slang --top wgx_booth_mul_formal wgx_csa_tree.sv wgx_booth_mul.sv wgx_booth_mul_formal.sv
booth: prep -top wgx_booth_mul_formal
clip: read_slang --top wgx_add_clip_formal wgx_add_fast.sv wgx_add_clip.sv wgx_add_clip_formal.sv
clip: prep -top wgx_add_clip_formal

[files]
rtl/common/wgx_csa_tree.sv
rtl/common/wgx_add_fast.sv
rtl/common/wgx_booth_mul.sv
rtl/common/wgx_add_clip.sv
dv/formal/arith/wgx_csa_tree_formal.sv
dv/formal/arith/wgx_add_fast_formal.sv
dv/formal/arith/wgx_booth_mul_formal.sv
dv/formal/arith/wgx_add_clip_formal.sv
