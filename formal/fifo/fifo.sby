[tasks]
depth3
depth4

[options]
mode prove
depth 8
timeout 600

[engines]
smtbmc yices

[script]
depth3: read_slang akm_fifo.sv akm_fifo_formal.sv --top akm_fifo_formal -G DEPTH=3
depth4: read_slang akm_fifo.sv akm_fifo_formal.sv --top akm_fifo_formal -G DEPTH=4
prep -top akm_fifo_formal

[files]
../../rtl/lib/akm_fifo.sv
akm_fifo_formal.sv
