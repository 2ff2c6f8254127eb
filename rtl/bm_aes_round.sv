// One AES-128 encryption round, combinational, state in FIPS byte order
module bm_aes_round (
    input  logic [127:0] state_i,
    input  logic [127:0] round_key_i,
    input  logic         final_i,
    output logic [127:0] state_o
);

  localparam int unsigned NUM_BYTES = 16;

  function automatic logic [7:0] xtime(logic [7:0] value);
    return {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
  endfunction

  // Byte n of the state sits at bits 127-8n down to 120-8n
  logic [NUM_BYTES-1:0][7:0] state_bytes;
  logic [NUM_BYTES-1:0][7:0] sub_bytes;
  logic [NUM_BYTES-1:0][7:0] shift_bytes;
  logic [NUM_BYTES-1:0][7:0] mix_bytes;
  logic [NUM_BYTES-1:0][7:0] out_bytes;

  // SubBytes
  for (genvar n = 0; n < NUM_BYTES; n++) begin : g_sbox
    assign state_bytes[n] = state_i[127-8*n-:8];

    bm_aes_sbox u_sbox (
        .in_i (state_bytes[n]),
        .out_o(sub_bytes[n])
    );
  end

  // ShiftRows: row r of column c comes from column c + r
  for (genvar c = 0; c < 4; c++) begin : g_shift_column
    for (genvar r = 0; r < 4; r++) begin : g_shift_row
      assign shift_bytes[4*c+r] = sub_bytes[4*((c+r)%4)+r];
    end
  end

  // MixColumns
  for (genvar c = 0; c < 4; c++) begin : g_mix_column
    for (genvar r = 0; r < 4; r++) begin : g_mix_row
      assign mix_bytes[4*c+r] = xtime(
          shift_bytes[4*c+r]
      ) ^ xtime(
          shift_bytes[4*c+(r+1)%4]
      ) ^ shift_bytes[4*c+(r+1)%4] ^ shift_bytes[4*c+(r+2)%4] ^ shift_bytes[4*c+(r+3)%4];
    end
  end

  // AddRoundKey
  for (genvar n = 0; n < NUM_BYTES; n++) begin : g_add_key
    assign out_bytes[n] = (final_i ? shift_bytes[n] : mix_bytes[n]) ^ round_key_i[127-8*n-:8];
    assign state_o[127-8*n-:8] = out_bytes[n];
  end

endmodule
