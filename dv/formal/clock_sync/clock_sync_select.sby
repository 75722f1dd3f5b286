[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 2
cover: mode cover
cover: depth 1

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang -G Width=4 clock_sync_select_check.sv --top clock_sync_select_check
prep -top clock_sync_select_check

[files]
clock_sync_select_check.sv
