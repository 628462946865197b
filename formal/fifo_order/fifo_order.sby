# Flop FIFO at depth 4 and depth 3 (a wrap that is not a power of two), width
# 3: the count equals writes minus reads and stays within the depth, the
# write pointer leads the read pointer by the count, and every entry leaves in
# order with the data it was written with. Reset, clear, push and pop are
# free, and the handshake is assumed. Unbounded proofs by property-directed
# reachability.

[tasks]
depth4
depth3

[options]
mode prove

[engines]
abc pdr

[script]
depth4: read_slang -U SYNTHESIS -D FORMAL -G DEPTH=4 --top fifo_order yf_fifo.sv fifo_order.sv
depth3: read_slang -U SYNTHESIS -D FORMAL -G DEPTH=3 --top fifo_order yf_fifo.sv fifo_order.sv
prep -top fifo_order
memory_map
opt -fast

[files]
../../rtl/common/yf_fifo.sv
fifo_order.sv
