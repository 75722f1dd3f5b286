[tasks]
prove

[options]
prove: mode bmc
prove: depth 48

[engines]
prove: abc bmc3

[script]
read_slang -D STG_NO_ASSERT -G SlotTicks=24 -I . stg_pkg.sv stg_guardian_pkg.sv stg_guardian_watch.sv stg_guardian_time.sv stg_guardian_span.sv stg_guardian_sync.sv stg_guardian_window.sv guardian_enable_check.sv --top guardian_enable_check
prep -top guardian_enable_check

[files]
../../../rtl/stg_assert.svh
../../../rtl/stg_pkg.sv
../../../rtl/stg_guardian_pkg.sv
../../../rtl/stg_guardian_watch.sv
../../../rtl/stg_guardian_time.sv
../../../rtl/stg_guardian_span.sv
../../../rtl/stg_guardian_sync.sv
../../../rtl/stg_guardian_window.sv
guardian_enable_check.sv
