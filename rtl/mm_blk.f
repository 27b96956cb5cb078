rtl/mm_blk_delta.sv
rtl/mm_blk_pool.sv
rtl/mm_blk_pblock.sv
rtl/mm_blk.sv
