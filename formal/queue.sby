# Fix queue: no record is lost, duplicated, reordered or altered between the
# fixes link and m_axis under any m_axis_tready pattern, and a record is
# refused only when the queue holds 16 or is writing the previous one, at
# N_CH = N_CODES = 2. One record and one beat are chosen freely and tracked
# through lv_regs. The prove task is unbounded (k-induction, k = 4), helped by
# invariants that place the chosen beat in the staging register, the RAM, the
# read pipeline or the beat buffer. The fixes link, the APB port and
# m_axis_tready are free inputs, and nothing is cut. The cover task reaches a
# stalled port with records waiting.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc boolector

[script]
read_slang -f rtl/lv_top.f -f rtl/sim/macros.f formal/lv_queue_proof.sv --top lv_queue_proof -G N_CH=2 -G N_CODES=2
prep -top lv_queue_proof

[files]
rtl rtl
formal/lv_queue_proof.sv formal/lv_queue_proof.sv
formal/lv_queue_state.svh formal/lv_queue_state.svh
