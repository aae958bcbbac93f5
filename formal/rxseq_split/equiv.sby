# ============================================================================
# equiv.sby : bkd_rxseq against its reference copy
# ============================================================================
#
# Unbounded proof by k-induction at depth 3, for STACKS = 2 and STACKS = 1.
# bkd_rxseq takes RDI_BYTES at its default of 256, whose group bus of four
# lanes is that of every build up to 256 bytes, so these two tasks cover the
# 64-, 128- and 256-byte builds of both stack counts. The reference has no
# eight-lane group, and the 512-byte build is not covered. run.sh adds the
# stack session bit of B1[0] and the receive drain to the reference copy.
# Both copies start in reset and take the same free inputs, the session bits
# among them, with no other assumption.

[tasks]
dual
single

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
dual: read_slang -I rtl/include -G STACKS=2 --top equiv_rxseq_split reference/bkd_rxseq_lane.v reference/bkd_rxseq_decide.v reference/bkd_rxseq_ack.v reference/bkd_rxseq_demux.v reference/bkd_rxseq.v rtl/rxseq/bkd_rxseq_lane.v rtl/rxseq/bkd_rxseq_decide.v rtl/rxseq/bkd_rxseq_ack.v rtl/rxseq/bkd_rxseq_demux.v rtl/rxseq/bkd_rxseq.v equiv_rxseq_split.sv
single: read_slang -I rtl/include -G STACKS=1 --top equiv_rxseq_split reference/bkd_rxseq_lane.v reference/bkd_rxseq_decide.v reference/bkd_rxseq_ack.v reference/bkd_rxseq_demux.v reference/bkd_rxseq.v rtl/rxseq/bkd_rxseq_lane.v rtl/rxseq/bkd_rxseq_decide.v rtl/rxseq/bkd_rxseq_ack.v rtl/rxseq/bkd_rxseq_demux.v rtl/rxseq/bkd_rxseq.v equiv_rxseq_split.sv
prep -top equiv_rxseq_split

[files]
rtl
reference
equiv_rxseq_split.sv
