// Random helpers shared by the primitive harnesses.
package tb_common_blocks_pkg;

  localparam int unsigned MAX_WIDTH = 1024;

  function automatic logic [MAX_WIDTH-1:0] random_bits();
    logic [MAX_WIDTH-1:0] bits;
    for (int word = 0; word < MAX_WIDTH / 32; word++) begin
      bits[word*32+:32] = $urandom;
    end
    return bits;
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

endpackage
