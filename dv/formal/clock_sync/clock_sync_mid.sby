[tasks]
bmc
limits
cover
selection
selection_cover

[options]
bmc: mode bmc
bmc: depth 21
limits: mode prove
limits: depth 4
cover: mode cover
cover: depth 21
selection: mode bmc
selection: depth 40
selection_cover: mode cover
selection_cover: depth 30

[engines]
bmc: smtbmc bitwuzla
limits: smtbmc yices
cover: smtbmc yices
selection: smtbmc yices
selection_cover: smtbmc yices

[script]
bmc: read_slang -D STG_NO_ASSERT -I . stg_pkg.sv stg_clock_sync_sort.sv stg_clock_sync.sv clock_sync_mid_check.sv --top clock_sync_mid_check
cover: read_slang -D STG_NO_ASSERT -I . stg_pkg.sv stg_clock_sync_sort.sv stg_clock_sync.sv clock_sync_mid_check.sv --top clock_sync_mid_check
limits: read_slang -D STG_NO_ASSERT -D CHECK_LIMITS -I . stg_pkg.sv stg_clock_sync_sort.sv stg_clock_sync.sv clock_sync_mid_check.sv --top clock_sync_mid_check
selection: read_slang -D STG_NO_ASSERT -D CHECK_SELECTION -I . stg_pkg.sv clock_sync_list_stub.sv stg_clock_sync.sv clock_sync_mid_check.sv --top clock_sync_mid_check
selection_cover: read_slang -D STG_NO_ASSERT -D CHECK_SELECTION -I . stg_pkg.sv clock_sync_list_stub.sv stg_clock_sync.sv clock_sync_mid_check.sv --top clock_sync_mid_check
prep -top clock_sync_mid_check

[files]
../../../rtl/stg_assert.svh
../../../rtl/stg_pkg.sv
../../../rtl/stg_clock_sync_sort.sv
../../../rtl/stg_clock_sync.sv
clock_sync_list_stub.sv
clock_sync_mid_check.sv
