// Line-level helpers over the libcrypto model

function automatic line_data_t pad_line(bit [127:0] key_enc, line_t line, bit [47:0] major,
                                        bit [6:0] minor);
  line_data_t pads;
  for (int b = 0; b < 4; b++)
  pads[128*b+:128] = bm_crypto_pkg::pad_of(key_enc, line, major, minor, 2'(b));
  return pads;
endfunction

function automatic bit [63:0] data_tag(bit [127:0] key_mac, line_t line, bit [47:0] major,
                                       bit [6:0] minor, line_data_t cipher);
  return bm_crypto_pkg::data_tag_of(key_mac, line, major, minor, cipher);
endfunction

// Counter-block fields
function automatic bit [47:0] block_major(line_data_t block);
  return block[47:0];
endfunction

function automatic int unsigned minor_position(int j);
  if (j < 11) return 48 + 7 * j;
  if (j < 29) return 128 + 7 * (j - 11);
  if (j < 47) return 256 + 7 * (j - 29);
  return 384 + 7 * (j - 47);
endfunction

function automatic bit [6:0] block_minor(line_data_t block, int j);
  return block[minor_position(j)+:7];
endfunction

// Bits of a counter block that the layout leaves at zero
function automatic line_data_t block_unused_mask();
  line_data_t mask = '1;
  mask[47:0] = '0;
  for (int j = 0; j < 64; j++) mask[minor_position(j)+:7] = '0;
  return mask;
endfunction
