# Unwrap order: every job taken by lv_usbl_unwrap leaves it exactly once, in
# the order taken, with its code, bank, t_ref, ref_ch, flags and close cycle
# unchanged, and it holds at most three jobs, at N_CH = 2. One job is chosen
# freely and tracked through the input register and the two result slots.
# The job link, the output ready, NCO_FWORD, CABLE_DELAY and the array banks
# are free inputs, and nothing is cut. The result slots are mapped to flops
# so that the fine differences, which no check reads, drop out of the model. The prove task is unbounded
# (k-induction, k = 10). The cover task reaches three jobs held behind a
# stalled output and the fourth job leaving.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc boolector

[script]
read_slang -f rtl/lv_usbl_top.f -f rtl/sim/macros.f formal/lv_unwrap_proof.sv --top lv_unwrap_proof -G N_CH=2
prep -top lv_unwrap_proof
memory_map
opt_clean

[files]
rtl rtl
formal/lv_unwrap_proof.sv formal/lv_unwrap_proof.sv
