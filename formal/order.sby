# Frame order: every accepted frame is processed exactly once per code, in
# index order, from s_axis through lv_ingest, lv_ddc and lv_corr, at N_CH = 2,
# N_CODES = 2, MAX_TAPS = 8 and MIN_READS = 64. Each stage is checked against
# its own input link, with one item there chosen freely:
#   ingest  every kept frame leaves as N_CH beats with its index, channel 0 first
#   ddc     every group of N_CH beats whose index falls on a channel leaves as
#           one baseband beat with that index and channel, in order
#   corr    every baseband beat leaves as N_CODES beats, code 0 first
# The three compose into the chain property. The ddc and corr tasks cut the
# link in front of their stage, so its input is free, and mark the tracked item
# in the index bits the stage only carries. Frames, RUN, the epoch, the
# registers and the sink's ready are free inputs. The ingest, ddc and corr
# tasks are unbounded (k-induction, k = 6, 16 and 12). The cover task reaches
# the second kept frame at the lv_ingest output.

[tasks]
ingest
ddc
corr
cover

[options]
ingest: mode prove
ingest: depth 6
ddc: mode prove
ddc: depth 16
corr: mode prove
corr: depth 12
cover: mode cover
cover: depth 30

[engines]
ingest: smtbmc yices
ddc: smtbmc yices
corr: smtbmc yices
cover: smtbmc boolector

[script]
ingest: read_slang --allow-hierarchical-const -D ORDER_CHECK_INGEST -f rtl/lv_top.f -f rtl/sim/macros.f formal/lv_order_proof.sv --top lv_order_proof -G N_CH=2 -G N_CODES=2 -G MAX_TAPS=8 -G MIN_READS=64
ddc: read_slang --allow-hierarchical-const -D ORDER_CHECK_DDC -f rtl/lv_top.f -f rtl/sim/macros.f formal/lv_order_proof.sv --top lv_order_proof -G N_CH=2 -G N_CODES=2 -G MAX_TAPS=8 -G MIN_READS=64
corr: read_slang --allow-hierarchical-const -D ORDER_CHECK_CORR -f rtl/lv_top.f -f rtl/sim/macros.f formal/lv_order_proof.sv --top lv_order_proof -G N_CH=2 -G N_CODES=2 -G MAX_TAPS=8 -G MIN_READS=64
cover: read_slang --allow-hierarchical-const -f rtl/lv_top.f -f rtl/sim/macros.f formal/lv_order_proof.sv --top lv_order_proof -G N_CH=2 -G N_CODES=2 -G MAX_TAPS=8 -G MIN_READS=64
hierarchy -top lv_order_proof
proc
ddc: cutpoint w:samples.valid w:samples.data
corr: cutpoint w:baseband.valid w:baseband.data
prep -top lv_order_proof

[files]
rtl rtl
formal/lv_order_proof.sv formal/lv_order_proof.sv
