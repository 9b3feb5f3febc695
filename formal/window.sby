# Detector windows: each code and channel sends at most one arrival per window,
# from the update that closes it, and every window closes at the latest on the
# N_w-th update after the one that opened it (N_w = 4L + W_DET, at least 1), at
# N_CH = N_CODES = 2. The prove task checks the detector without phase and the
# phase task the phase build (PHASE set, det_phase_msg_t), whose state word
# also carries the phases. One detector is chosen freely. The corr stream, the
# message sink, RUN, the epoch, the code enables and the live registers are
# free, and code lengths, W_DET and HOLDOFF are free constants. The CFAR
# decision, the power cells, the divider and the peak and first-path
# comparisons are cut to free values, and so is the CORDIC phase of the phase
# build, so the proof holds for any data. Both tasks are unbounded
# (k-induction, k = 6). Arming a detector takes 32 updates of 64 cycles, past
# what a cover run reaches, so windows are seen opening in simulation instead.

[tasks]
prove
phase

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
prove: read_slang -f rtl/lv_top.f -f rtl/sim/macros.f formal/lv_window_proof.sv --top lv_window_proof -G N_CH=2 -G N_CODES=2
phase: read_slang -D WINDOW_PHASE -f rtl/lv_usbl_top.f -f rtl/sim/macros.f formal/lv_window_proof.sv --top lv_window_proof -G N_CH=2 -G N_CODES=2
hierarchy -top lv_window_proof
proc
cutpoint w:u_detect.u_update.crossed w:u_detect.u_power.level w:u_detect.u_divider.delta
cutpoint w:u_detect.u_update.peak w:u_detect.u_update.higher w:u_detect.u_update.faint
phase: cutpoint w:u_detect.g_turns.cordic_turn
prep -top lv_window_proof

[files]
rtl rtl
formal/lv_window_proof.sv formal/lv_window_proof.sv
