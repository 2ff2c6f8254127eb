// libcrypto reference model imports and byte-order helpers
package bm_crypto_pkg;

  import bm_pkg::*;

  typedef logic [LINE_W-1:0] line_t;
  typedef byte unsigned block_bytes_t[AXI_STRB_W];
  typedef byte unsigned line_bytes_t[LINE_BYTES];

  // Keys and blocks in FIPS order, pads, lines and tags in lane order
  import "DPI-C" function int bm_dpi_aes_encrypt(
    input  bit [127:0] key,
    input  bit [127:0] plain,
    output bit [127:0] cipher
  );

  import "DPI-C" function int bm_dpi_pad(
    input bit [127:0] key,
    input longint unsigned line_addr,
    input longint unsigned major,
    input int unsigned minor,
    input int unsigned block,
    output bit [127:0] pad
  );

  import "DPI-C" function int bm_dpi_data_tag(
    input bit [127:0] key,
    input longint unsigned line_addr,
    input longint unsigned major,
    input int unsigned minor,
    input bit [511:0] line,
    output bit [63:0] tag
  );

  import "DPI-C" function int bm_dpi_node_tag(
    input bit [127:0] key,
    input longint unsigned line_addr,
    input int unsigned level,
    input bit [511:0] line,
    output bit [63:0] tag
  );

  import "DPI-C" function int bm_dpi_self_test();

  // Wrappers

  function automatic block_t pad_of(aes_key_t key, line_addr_t line_addr, major_t major,
                                    minor_t minor, logic [BEAT_W-1:0] block);
    bit [127:0] pad;
    if (bm_dpi_pad(key, 64'(line_addr), 64'(major), 32'(minor), 32'(block), pad) != 0)
      $fatal(1, "bm_dpi_pad failed");
    return pad;
  endfunction

  function automatic tag_t data_tag_of(aes_key_t key, line_addr_t line_addr, major_t major,
                                       minor_t minor, line_t line);
    bit [63:0] tag;
    if (bm_dpi_data_tag(key, 64'(line_addr), 64'(major), 32'(minor), line, tag) != 0)
      $fatal(1, "bm_dpi_data_tag failed");
    return tag;
  endfunction

  function automatic tag_t node_tag_of(aes_key_t key, line_addr_t line_addr,
                                       logic [TREE_LEVEL_W-1:0] level, line_t line);
    bit [63:0] tag;
    if (bm_dpi_node_tag(key, 64'(line_addr), 32'(level), line, tag) != 0)
      $fatal(1, "bm_dpi_node_tag failed");
    return tag;
  endfunction

  function automatic block_t aes_encrypt(aes_key_t key, block_t plain);
    bit [127:0] cipher;
    if (bm_dpi_aes_encrypt(key, plain, cipher) != 0) $fatal(1, "bm_dpi_aes_encrypt failed");
    return cipher;
  endfunction

  // Byte order conversions

  function automatic block_t lane_from_bytes(block_bytes_t bytes);
    block_t value;
    for (int k = 0; k < AXI_STRB_W; k++) value[8*k+:8] = bytes[k];
    return value;
  endfunction

  function automatic block_bytes_t bytes_from_lane(block_t value);
    block_bytes_t bytes;
    for (int k = 0; k < AXI_STRB_W; k++) bytes[k] = value[8*k+:8];
    return bytes;
  endfunction

  function automatic block_t fips_from_bytes(block_bytes_t bytes);
    block_t value;
    for (int i = 0; i < AXI_STRB_W; i++) value[BLOCK_W-1-8*i-:8] = bytes[i];
    return value;
  endfunction

  function automatic block_bytes_t bytes_from_fips(block_t value);
    block_bytes_t bytes;
    for (int i = 0; i < AXI_STRB_W; i++) bytes[i] = value[BLOCK_W-1-8*i-:8];
    return bytes;
  endfunction

  // A lane-order block and a FIPS-order block differ only in byte order
  function automatic block_t swap_bytes(block_t value);
    block_t swapped;
    for (int i = 0; i < AXI_STRB_W; i++) swapped[8*i+:8] = value[BLOCK_W-1-8*i-:8];
    return swapped;
  endfunction

  function automatic line_t line_from_beats(block_t beats[BEATS_PER_LINE]);
    line_t line;
    for (int b = 0; b < BEATS_PER_LINE; b++) line[BLOCK_W*b+:BLOCK_W] = beats[b];
    return line;
  endfunction

  // Model check against FIPS-197 and the bitwise GHASH
  function automatic int model_self_test();
    int failures;
    block_bytes_t key_bytes;
    block_bytes_t plain_bytes;
    block_t cipher;
    failures = bm_dpi_self_test();

    for (int i = 0; i < AXI_STRB_W; i++) begin
      key_bytes[i]   = byte'(i);
      plain_bytes[i] = byte'(8'h11 * i);
    end
    cipher = aes_encrypt(fips_from_bytes(key_bytes), fips_from_bytes(plain_bytes));
    if (cipher != 128'h69c4e0d86a7b0430d8cdb78070b4c55a) failures++;
    return failures;
  endfunction

endpackage
