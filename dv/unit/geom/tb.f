rtl/geom/otf_geom_checks.sv
dv/unit/geom/tb_geom.sv
