+incdir+${SWL_ROOT}/dv/formal
${SWL_ROOT}/dv/flow/formal/props/swl_flow_formal_pkg.sv
${SWL_ROOT}/dv/flow/formal/props/swl_flow_completion_props.sv
${SWL_ROOT}/dv/flow/formal/props/swl_flow_admission_props.sv
${SWL_ROOT}/dv/flow/formal/props/swl_flow_age_marks_props.sv
${SWL_ROOT}/dv/flow/formal/props/swl_flow_cmd_props.sv
${SWL_ROOT}/dv/flow/formal/props/swl_flow_props_bind.sv
