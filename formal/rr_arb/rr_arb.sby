# Round-robin arbiter serves a requester that keeps asking within N grants,
# at N = 2, 3, 5 and 8. prove: unbounded, by property-directed reachability
# (abc pdr). cover: depth 20, a requester served after exactly N - 1 others (N = 5).

[tasks]
n2 prove
n3 prove
n5 prove
n8 prove
n5_cover cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
n2: read_slang -DSYNTHESIS -G N=2 mvr_pkg.sv mvr_rr_arb.sv mvr_rr_arb_formal.sv --top mvr_rr_arb_formal
n3: read_slang -DSYNTHESIS -G N=3 mvr_pkg.sv mvr_rr_arb.sv mvr_rr_arb_formal.sv --top mvr_rr_arb_formal
n5: read_slang -DSYNTHESIS -G N=5 mvr_pkg.sv mvr_rr_arb.sv mvr_rr_arb_formal.sv --top mvr_rr_arb_formal
n5_cover: read_slang -DSYNTHESIS -G N=5 mvr_pkg.sv mvr_rr_arb.sv mvr_rr_arb_formal.sv --top mvr_rr_arb_formal
n8: read_slang -DSYNTHESIS -G N=8 mvr_pkg.sv mvr_rr_arb.sv mvr_rr_arb_formal.sv --top mvr_rr_arb_formal
prep -top mvr_rr_arb_formal

[files]
../../rtl/mvr_pkg.sv
../../rtl/mvr_rr_arb.sv
mvr_rr_arb_formal.sv
