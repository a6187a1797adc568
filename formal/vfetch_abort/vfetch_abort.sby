# Abort drain at the voxel fetch. The memory accepts an address within 3 cycles
# of showing it and returns the last beat of every burst within 12 cycles of
# its address. From the abort pulse, no new address is issued on either port,
# every beat returned is taken, and the abort is reported done within 65
# cycles. The fetch-level bound rests on the unit bounds below: each reorder
# buffer and the bitmap lookup is idle within 20 cycles of the abort, with no
# burst of its own left in flight, for twice the address wait because port 0
# serves two sources in turn.
# The memory may put RLAST on any beat and may return stray beats on IDs with
# no burst, the ID of an address not yet accepted among them, on either port.
# It honours r_ready. The bitmap lookup gets beats of its own line reads only,
# because the fetch sends every other beat of port 0 to the reorder buffer.
# Datapath abstraction: the reorder-buffer RAM keeps its read timing but no
# data, the bitmap occupancy bit, the nine decoded bitmap bits with their
# syndromes and corrected and uncorrectable flags and the address generator's
# request fields are cut to free values, and the fetch runs with 2 outstanding
# bursts per port. The decoders of the 32 SECDED lines kept the cover task
# undecided at step 14 after 1,800 s.
# rob: one reorder buffer at the built size (32 entries, 4-bit IDs, 16
# outstanding bursts of up to 8 beats), unbounded by k-induction (depth 12).
# bmp: the bitmap lookup at 4 lines and a 4-entry wait queue (at the built size of
# 32 and 32 the induction was still undecided after 15 minutes),
# unbounded by k-induction (depth 4), for any bricks, strip marks and neighbour
# masks. The line buffer and the wait queue are read as flops rather than as
# memories.
# fetch: the whole fetch, unbounded by k-induction (depth 4). The induction rests
# on invariants of the opacity query (its multiplier and the answers due) and of the
# skip-decision queue, which are also assertions in the RTL.
# rob_slow, fetch_slow: the same with the last beat within 168 cycles (a
# 40-cycle memory behind 16 bursts of 8 beats), a unit bound of 176 and a
# fetch bound of 177 cycles.
# cover: depth 25, an abort with bursts out on both ports and its done.

[tasks]
rob unit
bmp
fetch top
rob_slow unit
fetch_slow top
cover

[options]
unit: mode prove
unit: depth 12
bmp: mode prove
bmp: depth 4
top: mode prove
top: depth 4
cover: mode cover
cover: depth 25

[engines]
unit: smtbmc yices
bmp: smtbmc yices
top: smtbmc yices
cover: smtbmc yices

[script]
rob: read_slang -DSYNTHESIS mvr_pkg.sv mvr_fifo.sv ram_dp_control.sv mvr_vf_rob.sv mvr_vf_rob_abort_formal.sv --top mvr_vf_rob_abort_formal
rob_slow: read_slang -DSYNTHESIS -G LATENCY=168 -G BOUND=176 mvr_pkg.sv mvr_fifo.sv ram_dp_control.sv mvr_vf_rob.sv mvr_vf_rob_abort_formal.sv --top mvr_vf_rob_abort_formal
unit: prep -top mvr_vf_rob_abort_formal
bmp: read_slang -DSYNTHESIS --no-implicit-memories -G LINES=4 -G QUEUE_DEPTH=4 mvr_pkg.sv mvr_fifo.sv mvr_secded_enc.sv mvr_vf_bmp.sv mvr_vf_bmp_abort_formal.sv --top mvr_vf_bmp_abort_formal
bmp: prep -top mvr_vf_bmp_abort_formal
fetch_slow: read_slang -DSYNTHESIS -G UNIT_BOUND=176 -G BOUND=177 mvr_pkg.sv mvr_fifo.sv mvr_mul.sv ram_dp_control.sv mvr_vf_opq.sv mvr_vf_addr.sv mvr_secded_enc.sv mvr_vf_bmp.sv mvr_vf_rob.sv mvr_vf_pack.sv mvr_rsp_timer.sv mvr_vfetch.sv mvr_vfetch_abort_formal.sv --top mvr_vfetch_abort_formal
fetch: read_slang -DSYNTHESIS mvr_pkg.sv mvr_fifo.sv mvr_mul.sv ram_dp_control.sv mvr_vf_opq.sv mvr_vf_addr.sv mvr_secded_enc.sv mvr_vf_bmp.sv mvr_vf_rob.sv mvr_vf_pack.sv mvr_rsp_timer.sv mvr_vfetch.sv mvr_vfetch_abort_formal.sv --top mvr_vfetch_abort_formal
cover: read_slang -DSYNTHESIS mvr_pkg.sv mvr_fifo.sv mvr_mul.sv ram_dp_control.sv mvr_vf_opq.sv mvr_vf_addr.sv mvr_secded_enc.sv mvr_vf_bmp.sv mvr_vf_rob.sv mvr_vf_pack.sv mvr_rsp_timer.sv mvr_vfetch.sv mvr_vfetch_abort_formal.sv --top mvr_vfetch_abort_formal
top: prep -top mvr_vfetch_abort_formal
top: flatten
top: cutpoint w:dut.map_empty w:dut.addr_req w:dut.u_bmp.head_bit w:dut.u_bmp.head_uncorr w:dut.u_bmp.head_corr w:dut.u_bmp.head_syndrome
top: opt_clean
cover: prep -top mvr_vfetch_abort_formal
cover: flatten
cover: cutpoint w:dut.map_empty w:dut.addr_req w:dut.u_bmp.head_bit w:dut.u_bmp.head_uncorr w:dut.u_bmp.head_corr w:dut.u_bmp.head_syndrome
cover: opt_clean

[files]
../../rtl/mvr_pkg.sv
../../rtl/mvr_fifo.sv
../../rtl/mvr_mul.sv
ram_dp_control.sv
../../rtl/mvr_vf_opq.sv
../../rtl/mvr_vf_addr.sv
../../rtl/mvr_secded_enc.sv
../../rtl/mvr_vf_bmp.sv
../../rtl/mvr_vf_rob.sv
../../rtl/mvr_vf_pack.sv
../../rtl/mvr_rsp_timer.sv
../../rtl/mvr_vfetch.sv
abort_checks.svh
mvr_vf_rob_abort_formal.sv
mvr_vf_bmp_abort_formal.sv
mvr_vfetch_abort_formal.sv
