// a block of a constant input on each rail, every sample at or beyond its clip level
task automatic test_rail_blocks();
  param_set_t live;
  logic [SAMPLE_W-1:0] rails[2];
  rails = '{'1, '0};
  zero_set(live);
  stream_on = 1'b1;
  source = SOURCE_CONSTANT;
  foreach (rails[i]) begin
    constant_sample = rails[i];
    expect_hold(CODE_CLIPPING, live, 1'b0, $sformatf("constant 0x%04h", rails[i]));
  end
  reg_expect(ADDR_GENERATION, 32'hFFFF_FFFF, 0, "generation after held blocks");
endtask
