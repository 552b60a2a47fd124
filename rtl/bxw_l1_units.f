l1/bxw_l1_pkg.sv
l1/bxw_l1_state.sv
l1/bxw_l1_miss.sv
l1/bxw_l1_data.sv
l1/bxw_l1_port.sv
l1/bxw_l1_resp.sv
l1/bxw_l1_intake.sv
l1/bxw_l1_pipe_plru.sv
l1/bxw_l1_pipe.sv
l1/bxw_l1_top.sv
