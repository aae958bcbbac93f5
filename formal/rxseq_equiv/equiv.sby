# ============================================================================
# equiv.sby : bkd_rxseq against its reference copy
# ============================================================================
#
# Unbounded proof by k-induction for the dual and single builds. Both copies
# start in reset and take the same free inputs, with no other assumption.
# The two copies differ only in states that reset cannot reach (E = 0), so
# the harness also proves that E is never 0.

[tasks]
dual
single

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
dual: read_slang -I rtl/include -G STACKS=2 --top equiv_rxseq reference/bkd_rxseq_lane.v reference/bkd_rxseq.v rtl/rxseq/bkd_rxseq_lane.v rtl/rxseq/bkd_rxseq_decide.v rtl/rxseq/bkd_rxseq_ack.v rtl/rxseq/bkd_rxseq_demux.v rtl/rxseq/bkd_rxseq.v equiv_rxseq.sv
single: read_slang -I rtl/include -G STACKS=1 --top equiv_rxseq reference/bkd_rxseq_lane.v reference/bkd_rxseq.v rtl/rxseq/bkd_rxseq_lane.v rtl/rxseq/bkd_rxseq_decide.v rtl/rxseq/bkd_rxseq_ack.v rtl/rxseq/bkd_rxseq_demux.v rtl/rxseq/bkd_rxseq.v equiv_rxseq.sv
prep -top equiv_rxseq

[files]
rtl
reference
equiv_rxseq.sv
