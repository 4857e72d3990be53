[tasks]
flops
ram
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 12

[engines]
~cover: abc pdr
cover: smtbmc yices

[script]
~ram: read_slang -G Width=8 -G Depth=4 --top qh_fifo_formal qh_ram_1r1w.sv qh_fifo.sv qh_fifo_formal.sv
ram: read_slang -G Width=1025 -G Depth=4 -G CheckWidth=8 --top qh_fifo_formal qh_ram_1r1w.sv qh_fifo.sv qh_fifo_formal.sv
# a read that meets a write returns x, so leave it free rather than folded
setundef -anyseq
prep -top qh_fifo_formal

[files]
../../rtl/qh_ram_1r1w.sv
../../rtl/qh_fifo.sv
qh_fifo_formal.sv
