[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 36
cover: mode cover
cover: depth 24

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang -D STG_NO_ASSERT -G SlotTicks=8 -I . stg_pkg.sv stg_guardian_pkg.sv stg_guardian_watch.sv stg_guardian_time.sv stg_guardian_sync.sv stg_guardian_window.sv guardian_enable_check.sv --top guardian_enable_check
prep -top guardian_enable_check

[files]
../../../rtl/stg_assert.svh
../../../rtl/stg_pkg.sv
../../../rtl/stg_guardian_pkg.sv
../../../rtl/stg_guardian_watch.sv
../../../rtl/stg_guardian_time.sv
../../../rtl/stg_guardian_sync.sv
../../../rtl/stg_guardian_window.sv
guardian_enable_check.sv
