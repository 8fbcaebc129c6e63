rtl/cube/ctg_cube_pkg.sv
rtl/cube/ctg_cube_fe_in.sv
rtl/cube/ctg_cube_issue.sv
rtl/cube/ctg_cube_queue.sv
rtl/cube/ctg_cube_wb_in.sv
rtl/cube/ctg_cube_read.sv
rtl/cube/ctg_cube_write_arb.sv
rtl/cube/ctg_cube.sv
