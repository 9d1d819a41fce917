# Each task fixes one mode. The harness requires the last entry of the rule by the cycle
# given as Bound, so a depth three cycles above it covers the longest expansion of that
# mode, and an expansion that ran longer would fail the proof.
[tasks]
dirpe4
cgfe4
dirpe2
cgfe2
srge
cgfe1
prefix

[options]
mode bmc
dirpe4: depth 29
cgfe4: depth 29
dirpe2: depth 47
cgfe2: depth 47
srge: depth 71
cgfe1: depth 71
prefix: depth 75

[engines]
abc bmc3

[script]
prefix: read_slang -D ILA_SMALL_TABLE -D SYNTHESIS -G Mode=0 -G Bound=72 -I. ila_pkg.sv ila_rule_expander_pkg.sv ila_range_encoder.sv ila_rule_expander_gen.sv ila_rule_expander_buffer.sv ila_rule_expander_emit.sv ila_rule_expander.sv expander_formal.sv --top expander_formal
srge: read_slang -D ILA_SMALL_TABLE -D SYNTHESIS -G Mode=1 -G Bound=68 -I. ila_pkg.sv ila_rule_expander_pkg.sv ila_range_encoder.sv ila_rule_expander_gen.sv ila_rule_expander_buffer.sv ila_rule_expander_emit.sv ila_rule_expander.sv expander_formal.sv --top expander_formal
dirpe2: read_slang -D ILA_SMALL_TABLE -D SYNTHESIS -G Mode=2 -G Bound=44 -I. ila_pkg.sv ila_rule_expander_pkg.sv ila_range_encoder.sv ila_rule_expander_gen.sv ila_rule_expander_buffer.sv ila_rule_expander_emit.sv ila_rule_expander.sv expander_formal.sv --top expander_formal
dirpe4: read_slang -D ILA_SMALL_TABLE -D SYNTHESIS -G Mode=3 -G Bound=26 -I. ila_pkg.sv ila_rule_expander_pkg.sv ila_range_encoder.sv ila_rule_expander_gen.sv ila_rule_expander_buffer.sv ila_rule_expander_emit.sv ila_rule_expander.sv expander_formal.sv --top expander_formal
cgfe1: read_slang -D ILA_SMALL_TABLE -D SYNTHESIS -G Mode=4 -G Bound=68 -I. ila_pkg.sv ila_rule_expander_pkg.sv ila_range_encoder.sv ila_rule_expander_gen.sv ila_rule_expander_buffer.sv ila_rule_expander_emit.sv ila_rule_expander.sv expander_formal.sv --top expander_formal
cgfe2: read_slang -D ILA_SMALL_TABLE -D SYNTHESIS -G Mode=5 -G Bound=44 -I. ila_pkg.sv ila_rule_expander_pkg.sv ila_range_encoder.sv ila_rule_expander_gen.sv ila_rule_expander_buffer.sv ila_rule_expander_emit.sv ila_rule_expander.sv expander_formal.sv --top expander_formal
cgfe4: read_slang -D ILA_SMALL_TABLE -D SYNTHESIS -G Mode=6 -G Bound=26 -I. ila_pkg.sv ila_rule_expander_pkg.sv ila_range_encoder.sv ila_rule_expander_gen.sv ila_rule_expander_buffer.sv ila_rule_expander_emit.sv ila_rule_expander.sv expander_formal.sv --top expander_formal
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
