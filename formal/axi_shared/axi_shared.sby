# Shared manager: every burst a client hands over leaves the manager port once
# and in order with the client's ID, write data follows the grant order, and
# every response reaches its own client exactly once. Three clients (c3) and
# the built eight (c8), with the base-plane client favoured as in the design.
# A response passes to its client in the cycle the port takes it, or waits in a
# one-entry hold while the port's ready is low.
# prove: unbounded, by property-directed reachability (abc pdr).
# cover: depth 30, out-of-order read completion and a full outstanding count.

[tasks]
c3 prove
c8 prove
c3_cover cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
c3: read_slang -DSYNTHESIS -G NCLIENT=3 mvr_pkg.sv mvr_fifo.sv mvr_rr_arb.sv mvr_axi_shared.sv mvr_axi_shared_formal.sv --top mvr_axi_shared_formal
c3_cover: read_slang -DSYNTHESIS -G NCLIENT=3 mvr_pkg.sv mvr_fifo.sv mvr_rr_arb.sv mvr_axi_shared.sv mvr_axi_shared_formal.sv --top mvr_axi_shared_formal
c8: read_slang -DSYNTHESIS -G NCLIENT=8 mvr_pkg.sv mvr_fifo.sv mvr_rr_arb.sv mvr_axi_shared.sv mvr_axi_shared_formal.sv --top mvr_axi_shared_formal
prep -top mvr_axi_shared_formal

[files]
../../rtl/mvr_pkg.sv
../../rtl/mvr_fifo.sv
../../rtl/mvr_rr_arb.sv
../../rtl/mvr_axi_shared.sv
mvr_axi_shared_formal.sv
