rtl/hitstore/otf_hitstore_checks.sv
