[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 230
cover: mode cover
cover: depth 200

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D STG_NO_ASSERT -I . stg_pkg.sv stg_sync.sv stg_chan_dec_bit.sv chan_dec_flip_check.sv --top chan_dec_flip_check
prep -top chan_dec_flip_check

[files]
../../../../rtl/stg_assert.svh
../../../../rtl/stg_pkg.sv
../../../../rtl/lib/stg_sync.sv
../../../../rtl/stg_chan_dec_bit.sv
chan_dec_flip_check.sv
