${STG_ROOT}/dv/unit/membership/tb_membership.sv
