# ============================================================================
# bkd_stream_prop.sby : per-stack stream order at RETRY_DEPTH 4
# ============================================================================
#
# RETRY_DEPTH 4 lets at most four flits be sent and not yet acknowledged.
# The prove task is bounded to depth 19 (steps 0 to 18, one lclk each). The
# cover task reaches a replay that starts with four flits sent and none
# delivered, with the delivery of all four from the replay, at step 17, a
# Nak that restarts a replay still offering flits at step 13 (all delivered
# at step 16), two replays back to back at step 13 (all delivered at step
# 15), and the delivery of a flit taken in the last Active cycle at step 8.
#
# The lemma task checks the window invariants of the harness, bounded to
# depth 13. With them, k-induction of the stream rule did not close: at
# depth 6 and at depth 4 the induction step stayed undecided after 10
# minutes, so the rule is proved only to the bound.
#
# The retry buffer is mapped to flops and the multi-bit cells are split a few
# times over, so that the payload bits the property never reads drop out of
# the model. One pass leaves most of them, because each split frees the next
# stage. The prove task gives Yices the model after gate-level synthesis,
# which it decides in about two thirds of the time of the word-level model.
#
# read_slang keeps the variables of a static function as module storage,
# which gives latches and multiple drivers where a function is called in a
# loop. The copy of the RTL is therefore read with every function automatic,
# which describes the same logic because no RTL function keeps a value from
# one call to the next.

[tasks]
prove
lemma
cover

[options]
prove: mode bmc
prove: depth 19
lemma: mode bmc
lemma: depth 13
cover: mode cover
cover: depth 20

[engines]
prove:  smtbmc --syn yices
~prove: smtbmc yices

[script]
exec -- sed -i -E 's/^( *)function (automatic )?/\1function automatic /' rtl/*/*.v
~lemma: read_slang -I rtl/include --top bkd_stream_prop rtl/common/*.v rtl/arb/*.v rtl/retx/*.v rtl/txfmt/*.v rtl/rxseq/*.v formal/stream/bkd_stream_prop.sv
lemma:  read_slang -D BKD_STREAM_LEMMAS -I rtl/include --top bkd_stream_prop rtl/common/*.v rtl/arb/*.v rtl/retx/*.v rtl/txfmt/*.v rtl/rxseq/*.v formal/stream/bkd_stream_prop.sv
prep -flatten -top bkd_stream_prop
setundef -undriven -anyseq
memory_map
opt -fast
splitcells
opt_clean
splitcells
opt_clean
splitcells
opt_clean
splitcells
opt_clean

[files]
rtl                              rtl
formal/stream/bkd_stream_prop.sv formal/stream/bkd_stream_prop.sv
