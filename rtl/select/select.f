rtl/select/otf_select.sv
