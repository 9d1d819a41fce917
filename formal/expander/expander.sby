# Each task fixes one mode and a field width (w4 tasks at 4 bits, the others at 8). The harness
# requires the last entry of the rule by the cycle given as Bound, the longest expansion of that
# mode and width, so an expansion that ran longer fails the proof. The depth is three cycles above
# the bound, which covers the check of that cycle.
[tasks]
prefix
srge
dirpe2
dirpe4
cgfe1
cgfe2
cgfe4
prefix_w4
srge_w4
dirpe2_w4
dirpe4_w4
cgfe1_w4
cgfe2_w4
cgfe4_w4

[options]
mode bmc
prefix: depth 75
srge: depth 71
dirpe2: depth 47
dirpe4: depth 29
cgfe1: depth 71
cgfe2: depth 47
cgfe4: depth 29
prefix_w4: depth 40
srge_w4: depth 36
dirpe2_w4: depth 26
dirpe4_w4: depth 18
cgfe1_w4: depth 36
cgfe2_w4: depth 26
cgfe4_w4: depth 18

[engines]
abc bmc3

[script]
prefix: read_slang -D ILA_SMALL_TABLE -D SYNTHESIS -D FORMAL -G RangeW=8 -G Mode=0 -G Bound=72 -I. ila_pkg.sv ila_rule_expander_pkg.sv ila_range_encoder.sv ila_rule_expander_gen.sv ila_rule_expander_buffer.sv ila_rule_expander_emit.sv ila_rule_expander.sv expander_formal.sv --top expander_formal
srge: read_slang -D ILA_SMALL_TABLE -D SYNTHESIS -D FORMAL -G RangeW=8 -G Mode=1 -G Bound=68 -I. ila_pkg.sv ila_rule_expander_pkg.sv ila_range_encoder.sv ila_rule_expander_gen.sv ila_rule_expander_buffer.sv ila_rule_expander_emit.sv ila_rule_expander.sv expander_formal.sv --top expander_formal
dirpe2: read_slang -D ILA_SMALL_TABLE -D SYNTHESIS -D FORMAL -G RangeW=8 -G Mode=2 -G Bound=44 -I. ila_pkg.sv ila_rule_expander_pkg.sv ila_range_encoder.sv ila_rule_expander_gen.sv ila_rule_expander_buffer.sv ila_rule_expander_emit.sv ila_rule_expander.sv expander_formal.sv --top expander_formal
dirpe4: read_slang -D ILA_SMALL_TABLE -D SYNTHESIS -D FORMAL -G RangeW=8 -G Mode=3 -G Bound=26 -I. ila_pkg.sv ila_rule_expander_pkg.sv ila_range_encoder.sv ila_rule_expander_gen.sv ila_rule_expander_buffer.sv ila_rule_expander_emit.sv ila_rule_expander.sv expander_formal.sv --top expander_formal
cgfe1: read_slang -D ILA_SMALL_TABLE -D SYNTHESIS -D FORMAL -G RangeW=8 -G Mode=4 -G Bound=68 -I. ila_pkg.sv ila_rule_expander_pkg.sv ila_range_encoder.sv ila_rule_expander_gen.sv ila_rule_expander_buffer.sv ila_rule_expander_emit.sv ila_rule_expander.sv expander_formal.sv --top expander_formal
cgfe2: read_slang -D ILA_SMALL_TABLE -D SYNTHESIS -D FORMAL -G RangeW=8 -G Mode=5 -G Bound=44 -I. ila_pkg.sv ila_rule_expander_pkg.sv ila_range_encoder.sv ila_rule_expander_gen.sv ila_rule_expander_buffer.sv ila_rule_expander_emit.sv ila_rule_expander.sv expander_formal.sv --top expander_formal
cgfe4: read_slang -D ILA_SMALL_TABLE -D SYNTHESIS -D FORMAL -G RangeW=8 -G Mode=6 -G Bound=26 -I. ila_pkg.sv ila_rule_expander_pkg.sv ila_range_encoder.sv ila_rule_expander_gen.sv ila_rule_expander_buffer.sv ila_rule_expander_emit.sv ila_rule_expander.sv expander_formal.sv --top expander_formal
prefix_w4: read_slang -D ILA_SMALL_TABLE -D SYNTHESIS -D FORMAL -G RangeW=4 -G Mode=0 -G Bound=37 -I. ila_pkg.sv ila_rule_expander_pkg.sv ila_range_encoder.sv ila_rule_expander_gen.sv ila_rule_expander_buffer.sv ila_rule_expander_emit.sv ila_rule_expander.sv expander_formal.sv --top expander_formal
srge_w4: read_slang -D ILA_SMALL_TABLE -D SYNTHESIS -D FORMAL -G RangeW=4 -G Mode=1 -G Bound=33 -I. ila_pkg.sv ila_rule_expander_pkg.sv ila_range_encoder.sv ila_rule_expander_gen.sv ila_rule_expander_buffer.sv ila_rule_expander_emit.sv ila_rule_expander.sv expander_formal.sv --top expander_formal
dirpe2_w4: read_slang -D ILA_SMALL_TABLE -D SYNTHESIS -D FORMAL -G RangeW=4 -G Mode=2 -G Bound=23 -I. ila_pkg.sv ila_rule_expander_pkg.sv ila_range_encoder.sv ila_rule_expander_gen.sv ila_rule_expander_buffer.sv ila_rule_expander_emit.sv ila_rule_expander.sv expander_formal.sv --top expander_formal
dirpe4_w4: read_slang -D ILA_SMALL_TABLE -D SYNTHESIS -D FORMAL -G RangeW=4 -G Mode=3 -G Bound=15 -I. ila_pkg.sv ila_rule_expander_pkg.sv ila_range_encoder.sv ila_rule_expander_gen.sv ila_rule_expander_buffer.sv ila_rule_expander_emit.sv ila_rule_expander.sv expander_formal.sv --top expander_formal
cgfe1_w4: read_slang -D ILA_SMALL_TABLE -D SYNTHESIS -D FORMAL -G RangeW=4 -G Mode=4 -G Bound=33 -I. ila_pkg.sv ila_rule_expander_pkg.sv ila_range_encoder.sv ila_rule_expander_gen.sv ila_rule_expander_buffer.sv ila_rule_expander_emit.sv ila_rule_expander.sv expander_formal.sv --top expander_formal
cgfe2_w4: read_slang -D ILA_SMALL_TABLE -D SYNTHESIS -D FORMAL -G RangeW=4 -G Mode=5 -G Bound=23 -I. ila_pkg.sv ila_rule_expander_pkg.sv ila_range_encoder.sv ila_rule_expander_gen.sv ila_rule_expander_buffer.sv ila_rule_expander_emit.sv ila_rule_expander.sv expander_formal.sv --top expander_formal
cgfe4_w4: read_slang -D ILA_SMALL_TABLE -D SYNTHESIS -D FORMAL -G RangeW=4 -G Mode=6 -G Bound=15 -I. ila_pkg.sv ila_rule_expander_pkg.sv ila_range_encoder.sv ila_rule_expander_gen.sv ila_rule_expander_buffer.sv ila_rule_expander_emit.sv ila_rule_expander.sv expander_formal.sv --top expander_formal
prep -top expander_formal
async2sync
dffunmap

[files]
rtl/ila_pkg.sv
rtl/ila_assert.svh
rtl/ila_rule_expander_pkg.sv
rtl/ila_range_encoder.sv
rtl/ila_rule_expander_gen.sv
rtl/ila_rule_expander_buffer.sv
rtl/ila_rule_expander_emit.sv
rtl/ila_rule_expander.sv
formal/expander/expander_formal.sv
