# ============================================================================
# bkd_replay_longest.sby : longest Format 2 replay start by cover
# ============================================================================
#
# The replay harness with BKD_LONGEST has one cover for each start length up
# to one past the Format 2 bound with a throttled stack. Lengths past the
# longest start found stay unreached, so these tasks end in FAIL by design and
# are run by hand, not by formal/run.sh. The log lists each length reached and
# its step. The t tasks let the stacks be throttled.

[tasks]
l64   r64f
l128  r128f
l256  r256f
tl64  r64ft
tl128 r128ft
tl256 r256ft

[options]
mode cover
r64f:   depth 34
r64ft:  depth 34
r128f:  depth 30
r128ft: depth 30
r256f:  depth 28
r256ft: depth 28

[engines]
r64f:   smtbmc bitwuzla
r64ft:  smtbmc bitwuzla
r128f:  smtbmc yices
r128ft: smtbmc yices
r256f:  smtbmc bitwuzla
r256ft: smtbmc bitwuzla

[script]
exec -- sed -i -E 's/^( *)function (automatic )?/\1function automatic /' rtl/*/*.v
r64f:   read_slang -D BKD_F2 -D BKD_LONGEST -G RDI_BYTES=64 -I rtl/include --top bkd_replay_prop rtl/common/*.v rtl/arb/*.v rtl/retx/*.v rtl/txfmt/*.v rtl/txpack/*.v formal/replay/bkd_replay_prop.sv
r128f:  read_slang -D BKD_F2 -D BKD_LONGEST -G RDI_BYTES=128 -I rtl/include --top bkd_replay_prop rtl/common/*.v rtl/arb/*.v rtl/retx/*.v rtl/txfmt/*.v rtl/txpack/*.v formal/replay/bkd_replay_prop.sv
r256f:  read_slang -D BKD_F2 -D BKD_LONGEST -G RDI_BYTES=256 -I rtl/include --top bkd_replay_prop rtl/common/*.v rtl/arb/*.v rtl/retx/*.v rtl/txfmt/*.v rtl/txpack/*.v formal/replay/bkd_replay_prop.sv
r64ft:  read_slang -D BKD_F2 -D BKD_THROTTLE -D BKD_LONGEST -G RDI_BYTES=64 -I rtl/include --top bkd_replay_prop rtl/common/*.v rtl/arb/*.v rtl/retx/*.v rtl/txfmt/*.v rtl/txpack/*.v formal/replay/bkd_replay_prop.sv
r128ft: read_slang -D BKD_F2 -D BKD_THROTTLE -D BKD_LONGEST -G RDI_BYTES=128 -I rtl/include --top bkd_replay_prop rtl/common/*.v rtl/arb/*.v rtl/retx/*.v rtl/txfmt/*.v rtl/txpack/*.v formal/replay/bkd_replay_prop.sv
r256ft: read_slang -D BKD_F2 -D BKD_THROTTLE -D BKD_LONGEST -G RDI_BYTES=256 -I rtl/include --top bkd_replay_prop rtl/common/*.v rtl/arb/*.v rtl/retx/*.v rtl/txfmt/*.v rtl/txpack/*.v formal/replay/bkd_replay_prop.sv
prep -flatten -top bkd_replay_prop
setundef -undriven -anyseq

[files]
rtl                              rtl
formal/replay/bkd_replay_prop.sv formal/replay/bkd_replay_prop.sv
