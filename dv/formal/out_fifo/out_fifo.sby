[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top out_fifo_formal ank_ram_1r1w.sv ank_out_fifo.sv out_fifo_formal.sv
prep -top out_fifo_formal

[files]
rtl/ank_ram_1r1w.sv
rtl/ank_out_fifo.sv
dv/formal/out_fifo/out_fifo_formal.sv
