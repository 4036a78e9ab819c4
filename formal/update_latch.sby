[tasks]
tree_prove
tree_cover
leaf_one_prove
leaf_one_cover
leaf_two_prove

[options]
tree_prove: mode prove
tree_prove: depth 4
tree_cover: mode cover
tree_cover: depth 8
leaf_one_prove: mode prove
leaf_one_prove: depth 4
leaf_one_cover: mode cover
leaf_one_cover: depth 12
leaf_two_prove: mode prove
leaf_two_prove: depth 4

[engines]
smtbmc yices

[script]
tree_prove: read_slang fx_pkg.sv fx_update_tree_latch.sv fx_update_tree_latch_formal.sv --top fx_update_tree_latch_formal -G Slots=4 -G TreeWidth=1 -G ParentWidth=2
tree_cover: read_slang fx_pkg.sv fx_update_tree_latch.sv fx_update_tree_latch_formal.sv --top fx_update_tree_latch_formal -G Slots=4 -G TreeWidth=1 -G ParentWidth=2
tree_prove: prep -top fx_update_tree_latch_formal
tree_cover: prep -top fx_update_tree_latch_formal
leaf_one_prove: read_slang fx_pkg.sv fx_update_latch.sv fx_update_latch_formal.sv --top fx_update_latch_formal -G Slots=4 -G Entries=1 -G LatchKeyWidth=3
leaf_one_cover: read_slang fx_pkg.sv fx_update_latch.sv fx_update_latch_formal.sv --top fx_update_latch_formal -G Slots=4 -G Entries=1 -G LatchKeyWidth=3
leaf_two_prove: read_slang fx_pkg.sv fx_update_latch.sv fx_update_latch_formal.sv --top fx_update_latch_formal -G Slots=3 -G Entries=2 -G LatchKeyWidth=4
leaf_one_prove: prep -top fx_update_latch_formal
leaf_one_cover: prep -top fx_update_latch_formal
leaf_two_prove: prep -top fx_update_latch_formal

[files]
rtl/fx_pkg.sv
rtl/fx_update_tree_latch.sv
rtl/fx_update_latch.sv
dv/formal/fx_update_tree_latch_formal.sv
dv/formal/fx_update_latch_formal.sv
