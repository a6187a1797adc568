# Record queue writes each accepted job's record once, in acceptance order,
# with three posting sources, at 3 and 4 entries. A source posts again only
# after four quiet cycles, as the stages do. The descriptor read of the newest
# entry is accepted once, before any result is posted for it, and the record
# address event comes from the queue's own port. The SECDED RAM wrapper is
# replaced by an ideal RAM of the same read latency, so ECC paths are not
# covered here.
# prove: unbounded, by k-induction (depth 6). The induction rests on invariants
# that tie the queue's pointers, entries, posted results, RAM words and write
# state to the harness's acceptance numbers. Those on the queue's own ring are
# also assertions in the RTL. Without them, property-directed reachability came
# close to the runner's 30-minute limit at 3 entries and reached it at 4.
# cover: depth 40, a full queue written out past a wrap of the entries.

[tasks]
e3 prove
e4 prove
e3_cover cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
e3: read_slang -DSYNTHESIS -G REC_DEPTH=3 mvr_pkg.sv ram_dp_model.sv mvr_fe_recq.sv mvr_fe_recq_formal.sv --top mvr_fe_recq_formal
e3_cover: read_slang -DSYNTHESIS -G REC_DEPTH=3 mvr_pkg.sv ram_dp_model.sv mvr_fe_recq.sv mvr_fe_recq_formal.sv --top mvr_fe_recq_formal
e4: read_slang -DSYNTHESIS -G REC_DEPTH=4 mvr_pkg.sv ram_dp_model.sv mvr_fe_recq.sv mvr_fe_recq_formal.sv --top mvr_fe_recq_formal
prep -top mvr_fe_recq_formal

[files]
../../rtl/mvr_pkg.sv
../rob/ram_dp_model.sv
../../rtl/mvr_fe_recq.sv
mvr_fe_recq_formal.sv
