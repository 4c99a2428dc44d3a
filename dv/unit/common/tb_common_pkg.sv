package tb_common_pkg;

  function automatic logic [1023:0] random_bits();
    logic [1023:0] bits;
    for (int unsigned chunk = 0; chunk < 32; chunk++) begin
      bits[32*chunk+:32] = $urandom;
    end
    return bits;
  endfunction

endpackage
