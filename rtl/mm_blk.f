rtl/mm_blk_delta.sv
rtl/mm_blk_count.sv
rtl/mm_blk_wear.sv
rtl/mm_blk_bucket.sv
rtl/mm_blk_pool.sv
rtl/mm_blk_erase.sv
rtl/mm_blk_epoch.sv
rtl/mm_blk_pblock.sv
rtl/mm_blk_format.sv
rtl/mm_blk_load.sv
rtl/mm_blk.sv
