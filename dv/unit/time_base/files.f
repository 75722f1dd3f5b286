${STG_ROOT}/dv/unit/time_base/tb_time_base.sv
