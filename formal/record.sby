# Direction records: no record is lost, duplicated, reordered or altered
# between the fixes link and m_axis of lv_usbl_regs under any m_axis_tready
# pattern, and a record is refused only when the queue holds 16 or is writing
# the previous one, at N_CH = N_CODES = 2. The release task checks that the
# first beat of a record is never offered before its release cycle, and that
# a record that reached the queue at least 12 cycles before its release cycle
# is offered once that cycle has come and every earlier record has left. The
# unwrap and the direction solve are replaced by a free source that holds
# each record until it is taken and marks LATE as the direction solve does.
# Release cycles keep their order and lie within 2**29 cycles of the cycle in
# which their record is offered. One record and one beat are chosen freely.
# The prove task is unbounded (k-induction, k = 4). The release task is
# bounded (BMC, depth 32 from reset), cuts the queue memory's read data and
# assumes the queue facts that the prove task proves. The cover task reaches
# a stalled port with records waiting, a record held to its release and a
# LATE record.

[tasks]
prove
release
cover

[options]
prove: mode prove
prove: depth 4
release: mode bmc
release: depth 32
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
release: smtbmc yices
cover: smtbmc boolector

[script]
prove: read_slang -f rtl/lv_usbl_top.f -f rtl/sim/macros.f formal/lv_record_proof.sv --top lv_record_proof -G N_CH=2 -G N_CODES=2
release: read_slang -D RECORD_RELEASE -f rtl/lv_usbl_top.f -f rtl/sim/macros.f formal/lv_record_proof.sv --top lv_record_proof -G N_CH=2 -G N_CODES=2
cover: read_slang -D RECORD_RELEASE -f rtl/lv_usbl_top.f -f rtl/sim/macros.f formal/lv_record_proof.sv --top lv_record_proof -G N_CH=2 -G N_CODES=2
hierarchy -top lv_record_proof
proc
release: cutpoint w:u_regs.u_queue.ram_rdata
cover: cutpoint w:u_regs.u_queue.ram_rdata
prep -top lv_record_proof
release: memory_map
release: opt_clean

[files]
rtl rtl
formal/lv_record_proof.sv formal/lv_record_proof.sv
formal/lv_queue_state.svh formal/lv_queue_state.svh
