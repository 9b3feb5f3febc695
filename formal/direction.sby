# Direction solve latency: the record is offered exactly T_DIR (878) cycles
# after a job is accepted, T_ABORT (16) for an ABORTED job, one job at a time,
# at N_CH = 2. The record also carries close_cycle + T_UFIX as its release
# cycle and LATE exactly when the queue refused its first offer. The engine
# outputs are cut to free values, because nothing the engine returns steers
# the sequencer. The prove task is unbounded (k-induction, k = 3). The cover
# task reaches an ABORTED record that waits for the queue and a solve in its
# twentieth cycle.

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
read_slang -f rtl/lv_usbl_top.f -f rtl/sim/macros.f formal/lv_direction_proof.sv --top lv_direction_proof -G N_CH=2
hierarchy -top lv_direction_proof
proc
cutpoint w:fpe.rd_data w:fpe.preds
prep -top lv_direction_proof

[files]
rtl rtl
formal/lv_direction_proof.sv formal/lv_direction_proof.sv
