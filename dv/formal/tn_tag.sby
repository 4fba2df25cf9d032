[tasks]
prove
isolate
reach
repair
repair_reach

[options]
prove: mode prove
prove: depth 12
isolate: mode prove
isolate: depth 10
reach: mode cover
reach: depth 12
repair: mode bmc
repair: depth 30
repair_reach: mode cover
repair_reach: depth 30
repair_reach: vcd_sim on
timeout 1800

[engines]
prove: smtbmc yices
isolate: smtbmc yices
reach: smtbmc yices
repair: smtbmc --nopresat bitwuzla
repair_reach: smtbmc bitwuzla

[script]
prove: read_slang -D FORMAL -I include tn_pkg.sv tn_ram_1r1w.sv tn_tag_pkg.sv tn_tag_cmp.sv tn_tag_copies.sv tn_tag_mdata.sv tn_tag_rwtrack.sv tn_tag_mevict.sv tn_tag_mpipe.sv tn_tag_plru.sv tn_tag_repq.sv tn_tag_spipe.sv tn_tag_state.sv tn_tag_victim.sv tn_tag.sv tn_tag_props.sv --top tn_tag
isolate: read_slang -D FORMAL -D TN_TAG_ISOLATE -I include tn_pkg.sv tn_ram_1r1w.sv tn_tag_pkg.sv tn_tag_cmp.sv tn_tag_copies.sv tn_tag_mdata.sv tn_tag_rwtrack.sv tn_tag_mevict.sv tn_tag_mpipe.sv tn_tag_plru.sv tn_tag_repq.sv tn_tag_spipe.sv tn_tag_state.sv tn_tag_victim.sv tn_tag.sv tn_tag_props.sv --top tn_tag
reach: read_slang -D FORMAL -I include tn_pkg.sv tn_ram_1r1w.sv tn_tag_pkg.sv tn_tag_cmp.sv tn_tag_copies.sv tn_tag_mdata.sv tn_tag_rwtrack.sv tn_tag_mevict.sv tn_tag_mpipe.sv tn_tag_plru.sv tn_tag_repq.sv tn_tag_spipe.sv tn_tag_state.sv tn_tag_victim.sv tn_tag.sv tn_tag_props.sv --top tn_tag
repair: read_slang -D FORMAL -D TN_TAG_REPAIR -I include tn_pkg.sv tn_ram_1r1w.sv tn_tag_pkg.sv tn_tag_cmp.sv tn_tag_copies.sv tn_tag_mdata.sv tn_tag_rwtrack.sv tn_tag_mevict.sv tn_tag_mpipe.sv tn_tag_plru.sv tn_tag_repq.sv tn_tag_spipe.sv tn_tag_state.sv tn_tag_victim.sv tn_tag.sv tn_tag_props.sv --top tn_tag
repair_reach: read_slang -D FORMAL -D TN_TAG_REPAIR -I include tn_pkg.sv tn_ram_1r1w.sv tn_tag_pkg.sv tn_tag_cmp.sv tn_tag_copies.sv tn_tag_mdata.sv tn_tag_rwtrack.sv tn_tag_mevict.sv tn_tag_mpipe.sv tn_tag_plru.sv tn_tag_repq.sv tn_tag_spipe.sv tn_tag_state.sv tn_tag_victim.sv tn_tag.sv tn_tag_props.sv --top tn_tag
prep -top tn_tag
# Every register starts from its reset value except the line state and pseudo-LRU bits,
# which start from any value, so that evictions from full sets fall within the depth.
chformal -lower
sim -clock clk_i -resetn rst_ni -rstlen 3 -n 2 -w tn_tag
setattr -unset init w:u_state.state_q w:u_plru.plru_q
isolate: setattr -unset init w:u_props.check_set_q w:u_props.check_way_q

[files]
include/tn_assert.svh ../../rtl/include/tn_assert.svh
tn_pkg.sv ../../build/formal/tn_pkg_small.sv
../../rtl/ram/tn_ram_1r1w.sv
../../rtl/tag/tn_tag_pkg.sv
../../rtl/tag/tn_tag_cmp.sv
../../rtl/tag/tn_tag_copies.sv
../../rtl/tag/tn_tag_mdata.sv
../../rtl/tag/tn_tag_rwtrack.sv
../../rtl/tag/tn_tag_mevict.sv
../../rtl/tag/tn_tag_mpipe.sv
../../rtl/tag/tn_tag_plru.sv
../../rtl/tag/tn_tag_repq.sv
../../rtl/tag/tn_tag_spipe.sv
../../rtl/tag/tn_tag_state.sv
../../rtl/tag/tn_tag_victim.sv
../../rtl/tag/tn_tag.sv
tn_tag_props.sv
