# Solver latency: the record is offered exactly T_SOLVE cycles after a job is
# accepted (T_ABORT for an ABORTED job), at N_CH = 2. The engine outputs are
# cut to free values, because nothing the engine returns steers the sequencer.
# The prove task is unbounded (k-induction, k = 3). The cover task reaches an
# ABORTED record that waits for the queue. A solved record needs 2,347 cycles,
# past what a cover run reaches, and is seen in simulation instead.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
prove: depth 3
cover: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc boolector

[script]
read_slang -f rtl/lv_top.f -f rtl/sim/macros.f formal/lv_latency_proof.sv --top lv_latency_proof -G N_CH=2
hierarchy -top lv_latency_proof
proc
cutpoint w:fpe.rd_data w:fpe.preds
prep -top lv_latency_proof

[files]
rtl rtl
formal/lv_latency_proof.sv formal/lv_latency_proof.sv
