[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D STG_NO_ASSERT -G Width=4 -I . stg_clock_sync_sort.sv clock_sync_sort_check.sv --top clock_sync_sort_check
prep -top clock_sync_sort_check

[files]
../../../rtl/stg_assert.svh
../../../rtl/stg_clock_sync_sort.sv
clock_sync_sort_check.sv
