rtl/mm_ckpt_beat.sv
rtl/mm_ckpt_seq.sv
rtl/mm_ckpt_image.sv
rtl/mm_ckpt_flush.sv
rtl/mm_ckpt_writeback.sv
rtl/mm_ckpt.sv
