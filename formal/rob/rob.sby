# Reorder buffer at 4 entries, 1-bit IDs, 2 outstanding bursts of 1 or 2 beats.
# The RAM wrapper is replaced by an ideal RAM of the same latency.
# bmc: bounded proof of every assertion to depth 16. The cover task reaches a
# full buffer at step 11 and a tag wrap at step 12, so the bound spans a turn.

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 30

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS mvr_pkg.sv mvr_fifo.sv ram_dp_model.sv mvr_vf_rob.sv mvr_vf_rob_formal.sv --top mvr_vf_rob_formal
prep -top mvr_vf_rob_formal

[files]
../../rtl/mvr_pkg.sv
../../rtl/mvr_fifo.sv
ram_dp_model.sv
../../rtl/mvr_vf_rob.sv
mvr_vf_rob_formal.sv
