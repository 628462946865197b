# Output FIFO of the egress at depth 8 and data width 2, its RAM columns in
# registers: valid follows the count of beats taken minus beats taken by the
# host, a beat is dropped exactly when the FIFO holds its depth, the beat
# taken after a drop is flagged, and every entry leaves in order with its data
# and flag. Reset, run, beats, flags and ready are free. The assertions inside
# the modules are left out with SYNTHESIS. Unbounded proof by
# property-directed reachability.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --top egress_fifo_order yf_pkg.sv yf_ram_pkg.sv yf_ram_1r1w_macro.sv yf_ram_1r1w.sv yf_egress_fifo.sv egress_fifo_order.sv
prep -top egress_fifo_order
memory_map
opt -fast

[files]
../../rtl/pkg/yf_pkg.sv
../../rtl/common/yf_ram_pkg.sv
../../rtl/common/yf_ram_1r1w_macro.sv
../../rtl/common/yf_ram_1r1w.sv
../../rtl/rx/yf_egress_fifo.sv
egress_fifo_order.sv
