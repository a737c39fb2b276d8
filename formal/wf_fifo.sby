# wf_fifo against an ideal queue, at a power-of-two and an odd depth
[tasks]
prove_depth3 prove depth3
prove_depth4 prove depth4
cover_depth4 cover depth4

[options]
prove: mode prove
cover: mode cover
cover: depth 12
timeout 300

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
depth3: read_slang wf_fifo.sv wf_fifo_fv.sv --top wf_fifo_fv -G DEPTH=3
depth4: read_slang wf_fifo.sv wf_fifo_fv.sv --top wf_fifo_fv -G DEPTH=4
prep -top wf_fifo_fv
memory_map

[files]
../rtl/wf_fifo.sv
wf_fifo_fv.sv
