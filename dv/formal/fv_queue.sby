[tasks]
fifo4
fifo3
skid

[options]
mode prove

[engines]
abc pdr

[script]
fifo4: read_slang -D FORMAL -D SYNTHESIS ty_fifo.sv ty_skid.sv fv_queue.sv --top fv_queue -G SKID=0 -G DEPTH=4
fifo3: read_slang -D FORMAL -D SYNTHESIS ty_fifo.sv ty_skid.sv fv_queue.sv --top fv_queue -G SKID=0 -G DEPTH=3
skid: read_slang -D FORMAL -D SYNTHESIS ty_fifo.sv ty_skid.sv fv_queue.sv --top fv_queue -G SKID=1
prep -top fv_queue

[files]
../../rtl/common/ty_fifo.sv
../../rtl/common/ty_skid.sv
fv_queue.sv
