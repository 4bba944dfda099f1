# Output ordering, release bound and credits. The fifo task proves the FIFO
# with ank_out's credit and release registers modelled in the harness at
# depths of 4 and 8, unbounded. The out task takes ank_out whole at a FIFO
# depth of 4, unbounded, with its real credit and release registers. The LLRs
# and stream settings are tied to zero there, since only the tag, tlast and
# the bank reach the properties.
# The fifo_cover task shows that the full FIFO, a refused admission, a
# follow-on beat and a release are reached.
[tasks]
fifo small
fifo8 small
fifo_cover small
out

[options]
fifo: mode prove
fifo8: mode prove
fifo_cover: mode cover
fifo_cover: depth 16
out: mode prove

[engines]
fifo: abc pdr
fifo8: abc pdr
fifo_cover: smtbmc yices
out: abc pdr

[script]
fifo: read_slang -D SYNTHESIS -G WHOLE_OUT=0 -G FIFO_DEPTH=4 --top fv_out_order ank_pkg.sv ank_ram_1r1w.sv ank_out_fifo.sv fv_out_order.sv
fifo_cover: read_slang -D SYNTHESIS -G WHOLE_OUT=0 -G FIFO_DEPTH=4 --top fv_out_order ank_pkg.sv ank_ram_1r1w.sv ank_out_fifo.sv fv_out_order.sv
fifo8: read_slang -D SYNTHESIS -G WHOLE_OUT=0 -G FIFO_DEPTH=8 --top fv_out_order ank_pkg.sv ank_ram_1r1w.sv ank_out_fifo.sv fv_out_order.sv
out: read_slang -D SYNTHESIS -G WHOLE_OUT=1 -G FIFO_DEPTH=4 --top fv_out_order ank_pkg.sv ank_ram_1r1w.sv ank_out_fifo.sv ank_out.sv fv_out_order.sv
prep -top fv_out_order

[files]
rtl/ank_pkg.sv
rtl/ank_ram_1r1w.sv
rtl/ank_out_fifo.sv
rtl/ank_out.sv
dv/formal/out_order/fv_out_order.sv
