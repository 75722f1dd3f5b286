+incdir+${STG_ROOT}/dv/top
${STG_ROOT}/dv/common/stg_dv_pkg.sv
${STG_ROOT}/dv/common/stg_dv_axi_if.sv
${STG_ROOT}/dv/common/stg_dv_host_pkg.sv
${STG_ROOT}/dv/common/stg_dv_model_pkg.sv
${STG_ROOT}/dv/common/stg_dv_dyn_model_pkg.sv
${STG_ROOT}/dv/common/stg_dv_delay.sv
${STG_ROOT}/dv/common/stg_dv_osc.sv
${STG_ROOT}/dv/common/stg_dv_transceiver.sv
${STG_ROOT}/dv/common/stg_dv_star_gate.sv
${STG_ROOT}/dv/common/stg_dv_star.sv
${STG_ROOT}/dv/common/stg_dv_wire_mon.sv
${STG_ROOT}/dv/common/stg_dv_axi_mem.sv
${STG_ROOT}/dv/top/tb_top.sv
${STG_ROOT}/dv/common/stg_dv_cover.sv
${STG_ROOT}/dv/common/stg_dv_cover_guardian.sv
${STG_ROOT}/dv/common/stg_dv_cover_buffer.sv
${STG_ROOT}/dv/common/stg_dv_cover_timers.sv
${STG_ROOT}/dv/common/stg_dv_cover_chan_err.sv
${STG_ROOT}/dv/common/stg_dv_cover_ecc.sv
${STG_ROOT}/dv/common/stg_dv_cover_wb.sv
${STG_ROOT}/dv/formal/clock_sync/stg_clock_sync_check.sv
${STG_ROOT}/dv/formal/guardian/stg_guardian_enable_check.sv
${STG_ROOT}/dv/formal/msg/stg_msg_handoff_check.sv
