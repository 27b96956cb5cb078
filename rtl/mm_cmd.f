rtl/mm_cmd_queue.sv
rtl/mm_cmd_issue.sv
rtl/mm_cmd_result.sv
rtl/mm_cmd_done.sv
rtl/mm_cmd.sv
