rtl/geom/otf_geom_pkg.sv
rtl/geom/otf_geom_delay.sv
rtl/geom/otf_geom_valid_pipe.sv
rtl/geom/otf_geom_mul.sv
rtl/geom/otf_geom_cordic.sv
rtl/geom/otf_geom_table.sv
rtl/geom/otf_geom_lane.sv
rtl/geom/otf_geom.sv
