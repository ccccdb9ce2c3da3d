[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang --no-synthesis-define -D FORMAL imd_ram_1r1w.sv imd_fifo.sv imd_segbuf_freelist.sv imd_formal_freelist.sv --top imd_formal_freelist
prep -top imd_formal_freelist

[files]
rtl/imd_ram_1r1w.sv
rtl/imd_fifo.sv
rtl/imd_segbuf_freelist.sv
dv/formal/imd_formal_freelist.sv
