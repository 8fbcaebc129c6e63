rtl/cube/ctg_cube_pkg.sv
rtl/cube/ctg_cube_fe_in.sv
rtl/cube/ctg_cube_issue.sv
rtl/cube/ctg_cube.sv
