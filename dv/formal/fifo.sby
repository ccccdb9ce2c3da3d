[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang --no-synthesis-define -D FORMAL imd_fifo.sv imd_formal_fifo.sv --top imd_formal_fifo
prep -top imd_formal_fifo

[files]
rtl/imd_fifo.sv
dv/formal/imd_formal_fifo.sv
