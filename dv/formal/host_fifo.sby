[tasks]
prove_d4
prove_d8
cover_d4

[options]
prove_d4: mode prove
prove_d8: mode prove
cover_d4: mode cover
cover_d4: depth 16
timeout 900

[engines]
prove_d4: abc pdr
prove_d8: abc pdr
cover_d4: smtbmc yices

[script]
prove_d4: read_slang --top nmb_host_fifo_formal -G DEPTH=4 nmb_host_fifo.sv nmb_host_fifo_formal.sv
prove_d8: read_slang --top nmb_host_fifo_formal -G DEPTH=8 nmb_host_fifo.sv nmb_host_fifo_formal.sv
cover_d4: read_slang --top nmb_host_fifo_formal -G DEPTH=4 nmb_host_fifo.sv nmb_host_fifo_formal.sv
prep -top nmb_host_fifo_formal

[files]
rtl/central/nmb_host_fifo.sv
dv/formal/nmb_host_fifo_formal.sv
