${STG_ROOT}/dv/unit/poc/tb_poc_node.sv
${STG_ROOT}/dv/unit/poc/tb_poc.sv
