${STG_ROOT}/dv/unit/host_if/tb_host_if.sv
