[tasks]
order
resets
cover_order
cover_resets

[options]
# Prove without a bound on two entries (DEPTH_LOG2 1), the smallest FIFO whose pointers wrap
order: mode prove
resets: mode prove
cover_order: mode cover
cover_resets: mode cover
# Cover depth
# A clock rises at most every second step, so its edge n is at step 2n - 1 or later. With both
# clocks rising together, c_wrapped (the read that follows 2 DEPTH + 1 reads, the sixth at
# DEPTH 2) is the longest sequence. Edges 1 to 3 count the power-up reset and edge 4 takes both
# resets high. The read reset reaches the write side at edge 6, the write release reaches the read
# side at edge 8, and the first write pointer crosses at edge 10. The first two words are read at
# edges 11 and 12, and every further pair comes six edges later, two for the read pointer to
# cross, two for the writes and two for the write pointer to cross back. The sixth read is
# therefore at edge 24, which is step 47. A depth of 48 holds that trace, and the solver finds a
# shorter one at step 41 with the clocks out of step. The reset covers are shorter
# (c_read_after_restart is reached at step 25).
cover_order: depth 48
cover_resets: depth 48
multiclock on

[engines]
order: abc pdr
resets: abc pdr
cover_order: smtbmc boolector
cover_resets: smtbmc boolector

[script]
order: read_slang --top formal_afifo bbp_sync.sv bbp_rst_sync.sv bbp_afifo.sv formal_afifo.sv
cover_order: read_slang --top formal_afifo bbp_sync.sv bbp_rst_sync.sv bbp_afifo.sv formal_afifo.sv
resets: read_slang -D RESETS_ANYWHERE --top formal_afifo bbp_sync.sv bbp_rst_sync.sv bbp_afifo.sv formal_afifo.sv
cover_resets: read_slang -D RESETS_ANYWHERE --top formal_afifo bbp_sync.sv bbp_rst_sync.sv bbp_afifo.sv formal_afifo.sv
prep -top formal_afifo

[files]
../../rtl/lib/bbp_sync.sv
../../rtl/lib/bbp_rst_sync.sv
../../rtl/lib/bbp_afifo.sv
formal_afifo.sv
