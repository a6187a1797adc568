# The record queue against mutant M34 (w_sent_q reset to 1) as a miter from reset, at two
# entries with an ideal RAM of the wrapper's latency. Both copies start from the same
# contents of the registers and rows that reset leaves alone. Every output is compared,
# the write payloads while they are valid, and the copies' registers are kept in step.
# prove: unbounded, by k-induction (depth 2).

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS mvr_pkg.sv ram_dp_model.sv mvr_fe_recq.sv mvr_fe_recq_mutant.sv mvr_fe_recq_m34_miter.sv --top mvr_fe_recq_m34_miter
prep -top mvr_fe_recq_m34_miter

[files]
{root}/rtl/mvr_pkg.sv
{root}/formal/rob/ram_dp_model.sv
{root}/rtl/mvr_fe_recq.sv
{mutant}
{root}/dv/mutants/equiv/mvr_fe_recq_m34_miter.sv
