+incdir+${STG_ROOT}/dv/unit/msg_handler
${STG_ROOT}/dv/unit/msg_handler/tb_msg_handler.sv
${STG_ROOT}/dv/formal/msg/stg_msg_handoff_check.sv
