rtl/hitstore/otf_hitstore.sv
