dv/models/ila_tcam_macro.sv
