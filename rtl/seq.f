rtl/seq/sgof_seq_mul.sv
rtl/seq/sgof_seq_geom.sv
rtl/seq/sgof_seq.sv
rtl/seq/sgof_seq_chk.sv
