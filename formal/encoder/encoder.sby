# The encoder is combinational and carries its own checks, so the proof takes the encoder itself
# as the top level with every input free. Each task fixes the field width.
[tasks]
w16
w8
w4

[options]
mode prove

[engines]
abc pdr

[script]
w16: read_slang -D SYNTHESIS -D FORMAL -D ILA_FORMAL_COMB_CHECKS -I. ila_pkg.sv ila_range_encoder.sv -G RangeW=16 --top ila_range_encoder
w8: read_slang -D SYNTHESIS -D FORMAL -D ILA_FORMAL_COMB_CHECKS -I. ila_pkg.sv ila_range_encoder.sv -G RangeW=8 --top ila_range_encoder
w4: read_slang -D SYNTHESIS -D FORMAL -D ILA_FORMAL_COMB_CHECKS -I. ila_pkg.sv ila_range_encoder.sv -G RangeW=4 --top ila_range_encoder
prep -flatten -top ila_range_encoder

[files]
rtl/ila_pkg.sv
rtl/ila_assert.svh
rtl/ila_range_encoder.sv
