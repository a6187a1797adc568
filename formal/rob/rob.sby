# Reorder buffer: every brick is read out once, whole and in request order,
# only after its burst has ended, with its own beats and error flag, from
# responses in any order; every beat read leaves next after those read before
# it, unchanged, and an abort drops every brick and beat that has not left.
# The memory may end a burst early or late and may return beats of IDs with no
# burst. A brick of the wrong length is poisoned and sent as zero beats without
# a RAM read, beats past the last requested one are dropped, and every stray
# beat, erroring beat and wrong length is reported once, one event a cycle.
# A beat on the ID of an address that is valid but not yet accepted, in the
# cycle of its acceptance too, is a stray beat. The memory is assumed to honour
# r_ready.
# A brick with one tag, fixed but arbitrary, is picked at random, and so is a
# beat, so every brick and beat is covered. The RAM wrapper is replaced by an
# ideal RAM with the same latency and write forwarding, and data is 2 bits wide.
# prove: unbounded, by k-induction (depth 6), at 4 entries, 1-bit IDs and 2
# outstanding bursts of 1 or 2 beats. The induction rests on invariants that tie
# the buffer's entries, IDs, read pipeline and queue to the memory model, the
# tracked brick and the tracked beat. Those on the buffer's own state are also
# assertions in the RTL. Without them, property-directed reachability did not
# finish within the runner's 30-minute limit.
# full: the built size (32 entries, 4-bit IDs, 16 outstanding bursts of up to
# 8 beats), bounded to depth 10.
# cover: depth 30, a full buffer, a tag wrap, a beat stored as another is read
# or sent, an abort with every burst out, a dropped beat, a brick sent after an
# abort, an early and a late RLAST, a stray beat, one on the ID of a waiting
# address, a held beat, and a brick of the wrong length sent.

[tasks]
prove
full
cover

[options]
prove: mode prove
prove: depth 6
full: mode bmc
full: depth 10
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc yices
full: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang -DSYNTHESIS mvr_pkg.sv mvr_fifo.sv ram_dp_model.sv mvr_vf_rob.sv mvr_vf_rob_formal.sv --top mvr_vf_rob_formal
cover: read_slang -DSYNTHESIS mvr_pkg.sv mvr_fifo.sv ram_dp_model.sv mvr_vf_rob.sv mvr_vf_rob_formal.sv --top mvr_vf_rob_formal
full: read_slang -DSYNTHESIS -G DEPTH=32 -G ID_W=4 -G MAX_OUTSTANDING=16 -G BEATS=8 mvr_pkg.sv mvr_fifo.sv ram_dp_model.sv mvr_vf_rob.sv mvr_vf_rob_formal.sv --top mvr_vf_rob_formal
prep -top mvr_vf_rob_formal

[files]
../../rtl/mvr_pkg.sv
../../rtl/mvr_fifo.sv
ram_dp_model.sv
../../rtl/mvr_vf_rob.sv
mvr_vf_rob_formal.sv
