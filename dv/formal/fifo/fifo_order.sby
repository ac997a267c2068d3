[tasks]
pdr_ratio2
pdr_ratio2_4
pdr_async
bmc_async16
cover

[options]
pdr_ratio2: mode prove
pdr_ratio2_4: mode prove
pdr_async: mode prove
bmc_async16: mode bmc
bmc_async16: depth 40
cover: mode cover
cover: depth 60
multiclock on

[engines]
pdr_ratio2: abc pdr
pdr_ratio2_4: abc pdr
pdr_async: abc pdr
bmc_async16: abc bmc3
cover: smtbmc yices

[script]
read_verilog -sv -formal fuj_sync.v fuj_rst_sync.v fuj_async_fifo.v fuj_async_fifo_fv.sv
pdr_ratio2: chparam -set RATIO2 1 fuj_async_fifo_fv
pdr_ratio2_4: chparam -set RATIO2 1 -set ADDR_W 2 fuj_async_fifo_fv
pdr_async: chparam -set ADDR_W 2 fuj_async_fifo_fv
cover: chparam -set ADDR_W 2 fuj_async_fifo_fv
prep -top fuj_async_fifo_fv

[files]
../../../rtl/fuj_sync.v
../../../rtl/fuj_rst_sync.v
../../../rtl/fuj_async_fifo.v
fuj_async_fifo_fv.sv
