${STG_ROOT}/dv/common/stg_dv_pkg.sv
${STG_ROOT}/dv/common/stg_dv_osc.sv
${STG_ROOT}/dv/unit/guardian/grd_model_pkg.sv
${STG_ROOT}/dv/unit/guardian/tb_guardian.sv
${STG_ROOT}/dv/formal/guardian/stg_guardian_enable_check.sv
