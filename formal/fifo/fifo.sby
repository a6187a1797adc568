# FIFO keeps every entry exactly once and in order, at depths 1, 3 and 4.
# prove: unbounded, by property-directed reachability (abc pdr).
# cover: depth 16, a full FIFO popped and a wrap of the sequence numbers.

[tasks]
d1 prove
d3 prove
d4 prove
d3_cover cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
d1: read_slang -DSYNTHESIS -G DEPTH=1 mvr_pkg.sv mvr_fifo.sv mvr_fifo_formal.sv --top mvr_fifo_formal
d3: read_slang -DSYNTHESIS -G DEPTH=3 mvr_pkg.sv mvr_fifo.sv mvr_fifo_formal.sv --top mvr_fifo_formal
d3_cover: read_slang -DSYNTHESIS -G DEPTH=3 mvr_pkg.sv mvr_fifo.sv mvr_fifo_formal.sv --top mvr_fifo_formal
d4: read_slang -DSYNTHESIS -G DEPTH=4 mvr_pkg.sv mvr_fifo.sv mvr_fifo_formal.sv --top mvr_fifo_formal
prep -top mvr_fifo_formal

[files]
../../rtl/mvr_pkg.sv
../../rtl/mvr_fifo.sv
mvr_fifo_formal.sv
