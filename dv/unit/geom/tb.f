-f rtl/geom/geom_checks.f
dv/unit/geom/tb_geom.sv
