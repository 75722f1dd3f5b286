${STG_ROOT}/dv/unit/clock_sync/cs_model_pkg.sv
${STG_ROOT}/dv/unit/clock_sync/tb_clock_sync.sv
${STG_ROOT}/dv/formal/clock_sync/stg_clock_sync_check.sv
