[tasks]
d1
d2
d3
d4
d16

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
d1: read_slang -D SYNTHESIS -D FORMAL -I. ila_fifo.sv fifo_reference.sv fifo_formal.sv -G Width=3 -G Depth=1 --top fifo_formal
d2: read_slang -D SYNTHESIS -D FORMAL -I. ila_fifo.sv fifo_reference.sv fifo_formal.sv -G Width=3 -G Depth=2 --top fifo_formal
d3: read_slang -D SYNTHESIS -D FORMAL -I. ila_fifo.sv fifo_reference.sv fifo_formal.sv -G Width=3 -G Depth=3 --top fifo_formal
d4: read_slang -D SYNTHESIS -D FORMAL -I. ila_fifo.sv fifo_reference.sv fifo_formal.sv -G Width=3 -G Depth=4 --top fifo_formal
d16: read_slang -D SYNTHESIS -D FORMAL -I. ila_fifo.sv fifo_reference.sv fifo_formal.sv -G Width=3 -G Depth=16 --top fifo_formal
prep -flatten -top fifo_formal
async2sync
dffunmap

[files]
rtl/ila_assert.svh
rtl/ila_fifo.sv
formal/fifo/fifo_reference.sv
formal/fifo/fifo_formal.sv
