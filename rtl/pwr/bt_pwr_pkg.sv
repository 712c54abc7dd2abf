// Shared constants of the power sequencer and its tag-shadow record format.
package bt_pwr_pkg;

  import bt_pkg::*;

  localparam int CRC_W = 32;
  localparam int SEQ_W = 16;
  localparam int VALIDITY_BODY_W = 96;
  localparam logic [31:0] VALIDITY_MAGIC = 32'h5348_4457;
  localparam int SHADOW_INSTANCE_BASE = 32;  // MRAM model instances of the tag shadows

  // 384-bit records when twelve entries, the sequence number and the CRC fit, else 512
  function automatic int record_width(input int tag_w);
    return MRAM_WAYS * (tag_w + 4) + SEQ_W + CRC_W <= 384 ? 384 : 512;
  endfunction

  function automatic int records_per_group(input int tag_w);
    return record_width(tag_w) == 384 ? 4 : 1;
  endfunction

  function automatic int words_per_group(input int tag_w);
    return record_width(tag_w) == 384 ? 3 : 1;
  endfunction

endpackage
