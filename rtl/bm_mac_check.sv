// Per-slot state of the data-line tag checks.
// Each slot keeps the XOR of the first 64 bits of L*H, the line hash, the mask and the stored
// tag, in whatever order they arrive, and the line matches when all are in and the sum is zero.
// When beat 3 of a line is presented we copy the slot's sum aside, so the hash can be compared
// in the next cycle without reading the slot array on that path. Results that complete any
// other way are queued per slot and leave one a cycle, lowest slot first.
module bm_mac_check
  import bm_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      enable_i,
    input  logic      zeroize_i,
    input  tag_t      length_hash_i,
    input  logic      open_valid_i,
    input  chk_slot_t open_slot_i,
    input  logic      tag_valid_i,
    input  chk_slot_t tag_slot_i,
    input  tag_t      tag_i,
    input  logic      mask_valid_i,
    input  chk_slot_t mask_slot_i,
    input  tag_t      mask_i,
    input  logic      last_beat_valid_i,
    input  chk_slot_t last_beat_slot_i,
    input  tag_t      hash_i,
    output logic      result_valid_o,
    output chk_slot_t result_slot_o,
    output logic      result_match_o,
    output logic      busy_o
);

  localparam int unsigned NUM_SLOTS = NUM_CHK_SLOTS;

  typedef struct packed {
    logic open;
    logic hash;
    logic mask;
    logic tag;
  } parts_t;

  function automatic logic complete(parts_t parts);
    return parts.open && parts.hash && parts.mask && parts.tag;
  endfunction

  tag_t [NUM_SLOTS-1:0] sum_q;
  parts_t [NUM_SLOTS-1:0] parts_q;
  logic [NUM_SLOTS-1:0] pending_q;
  logic [NUM_SLOTS-1:0] match_q;

  // Events of this cycle
  logic open_event;
  logic tag_event;
  logic mask_event;
  logic store_event;
  logic capture_event;

  logic fast_valid_q;
  logic fast_ready_q;
  chk_slot_t fast_slot_q;
  tag_t fast_sum_q;
  parts_t fast_parts_q;

  assign open_event = open_valid_i && enable_i;
  assign tag_event = tag_valid_i && enable_i;
  assign mask_event = mask_valid_i && enable_i;
  assign capture_event = last_beat_valid_i && enable_i;
  assign store_event = fast_valid_q && !fast_ready_q;

  function automatic logic [NUM_SLOTS-1:0] decode(chk_slot_t slot);
    logic [NUM_SLOTS-1:0] select;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      select[s] = (slot == CHK_SLOT_W'(s));
    end
    return select;
  endfunction

  function automatic tag_t read_sum(tag_t [NUM_SLOTS-1:0] sums, logic [NUM_SLOTS-1:0] select);
    tag_t value;
    value = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      value |= sums[s] & {TAG_W{select[s]}};
    end
    return value;
  endfunction

  function automatic parts_t read_parts(parts_t [NUM_SLOTS-1:0] parts,
                                        logic [NUM_SLOTS-1:0] select);
    parts_t value;
    value = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      value |= parts[s] & {$bits(parts_t) {select[s]}};
    end
    return value;
  endfunction

  logic [NUM_SLOTS-1:0] open_select;
  logic [NUM_SLOTS-1:0] tag_select;
  logic [NUM_SLOTS-1:0] mask_select;
  logic [NUM_SLOTS-1:0] store_select;
  logic [NUM_SLOTS-1:0] capture_select;
  logic [NUM_SLOTS-1:0] open_hit;
  logic [NUM_SLOTS-1:0] tag_hit;
  logic [NUM_SLOTS-1:0] mask_hit;
  logic [NUM_SLOTS-1:0] store_hit;

  assign open_select = decode(open_slot_i);
  assign tag_select = decode(tag_slot_i);
  assign mask_select = decode(mask_slot_i);
  assign store_select = decode(fast_slot_q);
  assign capture_select = decode(last_beat_slot_i);

  assign open_hit = open_select & {NUM_SLOTS{open_event}};
  assign tag_hit = tag_select & {NUM_SLOTS{tag_event}};
  assign mask_hit = mask_select & {NUM_SLOTS{mask_event}};
  assign store_hit = store_select & {NUM_SLOTS{store_event}};

  // Channel reads, one for each event that can land on any slot. Every channel adds all events
  // of the cycle that land on its own slot, so channels that meet on a slot write the same value.
  typedef struct packed {
    tag_t   sum;
    parts_t parts;
    logic   zero;
  } channel_t;

  typedef struct packed {
    logic      tag_on;
    chk_slot_t tag_slot;
    tag_t      tag;
    logic      mask_on;
    chk_slot_t mask_slot;
    tag_t      mask;
    logic      store_on;
    chk_slot_t store_slot;
    tag_t      hash;
  } events_t;

  events_t cycle_events;

  assign cycle_events = '{
          tag_on: tag_event,
          tag_slot: tag_slot_i,
          tag: tag_i,
          mask_on: mask_event,
          mask_slot: mask_slot_i,
          mask: mask_i,
          store_on: store_event,
          store_slot: fast_slot_q,
          hash: hash_i
      };

  function automatic channel_t merge(tag_t base_sum, parts_t base_parts, chk_slot_t slot,
                                     events_t events);
    channel_t channel;
    logic tag_here;
    logic mask_here;
    logic store_here;
    tag_here = events.tag_on && (events.tag_slot == slot);
    mask_here = events.mask_on && (events.mask_slot == slot);
    store_here = events.store_on && (events.store_slot == slot);
    channel.sum = base_sum ^ (events.tag & {TAG_W{tag_here}})
        ^ (events.mask & {TAG_W{mask_here}}) ^ (events.hash & {TAG_W{store_here}});
    channel.parts = base_parts;
    channel.parts.tag |= tag_here;
    channel.parts.mask |= mask_here;
    channel.parts.hash |= store_here;
    channel.zero = (channel.sum == '0);
    return channel;
  endfunction

  // Base of a channel: the slot as stored, or a fresh check opened in this cycle
  tag_t   tag_base_sum;
  tag_t   mask_base_sum;
  tag_t   capture_base_sum;
  parts_t tag_base_parts;
  parts_t mask_base_parts;
  parts_t capture_base_parts;
  localparam parts_t OPENED = '{open: 1'b1, default: 1'b0};

  always_comb begin
    tag_base_sum   = read_sum(sum_q, tag_select);
    tag_base_parts = read_parts(parts_q, tag_select);
    if (|(open_hit & tag_select)) begin
      tag_base_sum   = length_hash_i;
      tag_base_parts = OPENED;
    end
    mask_base_sum   = read_sum(sum_q, mask_select);
    mask_base_parts = read_parts(parts_q, mask_select);
    if (|(open_hit & mask_select)) begin
      mask_base_sum   = length_hash_i;
      mask_base_parts = OPENED;
    end
    capture_base_sum   = read_sum(sum_q, capture_select);
    capture_base_parts = read_parts(parts_q, capture_select);
    if (|(open_hit & capture_select)) begin
      capture_base_sum   = length_hash_i;
      capture_base_parts = OPENED;
    end
  end

  channel_t tag_channel;
  channel_t mask_channel;
  channel_t store_channel;
  channel_t capture_channel;

  assign tag_channel = merge(tag_base_sum, tag_base_parts, tag_slot_i, cycle_events);
  assign mask_channel = merge(mask_base_sum, mask_base_parts, mask_slot_i, cycle_events);
  assign capture_channel = merge(
      capture_base_sum, capture_base_parts, last_beat_slot_i, cycle_events
  );

  // The stored slot still holds the copy taken a cycle earlier, because only a tag or a mask can
  // have landed on it since, so this channel needs no read of the array.
  assign store_channel = merge(fast_sum_q, fast_parts_q, fast_slot_q, cycle_events);

  logic unused_capture_zero;
  assign unused_capture_zero = capture_channel.zero;

  // Fast compare of the last beat
  logic fast_fire;
  logic fast_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fast_valid_q <= 1'b0;
    end else if (zeroize_i) begin
      fast_valid_q <= 1'b0;
    end else if (capture_event || fast_valid_q) begin
      fast_valid_q <= capture_event;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fast_ready_q <= 1'b0;
      fast_slot_q  <= '0;
      fast_parts_q <= '0;
    end else if (capture_event) begin
      fast_ready_q <= capture_channel.parts.open && capture_channel.parts.mask
          && capture_channel.parts.tag;
      fast_slot_q <= last_beat_slot_i;
      fast_parts_q <= capture_channel.parts;
    end
  end

  always_ff @(posedge clk_i) begin
    if (zeroize_i) begin
      fast_sum_q <= '0;
    end else if (capture_event) begin
      fast_sum_q <= capture_channel.sum;
    end
  end

  assign fast_fire  = fast_valid_q && fast_ready_q;
  assign fast_match = (fast_sum_q ^ hash_i) == '0;

  // Slot updates
  logic [NUM_SLOTS-1:0] result_clear;
  logic zeroize_q;

  // A zeroize clears L*H in its own cycle, and no event can land on a slot in the next one. We
  // then write every sum and match bit from the open value, which is zero by then, so the clear
  // adds no gate to the slot data path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zeroize_q <= 1'b0;
    end else if (zeroize_i || zeroize_q) begin
      zeroize_q <= zeroize_i;
    end
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    logic write;
    channel_t update;
    logic finish;

    assign write = open_hit[s] || tag_hit[s] || mask_hit[s] || store_hit[s];

    always_comb begin
      if (mask_hit[s]) begin
        update = mask_channel;
      end else if (tag_hit[s]) begin
        update = tag_channel;
      end else if (store_hit[s]) begin
        update = store_channel;
      end else begin
        update = '{sum: length_hash_i, parts: OPENED, zero: 1'b0};
      end
    end

    assign finish = write && complete(update.parts) && !complete(parts_q[s]);

    always_ff @(posedge clk_i) begin
      if (write || zeroize_q) begin
        sum_q[s] <= update.sum;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        parts_q[s] <= '0;
      end else if (zeroize_i) begin
        parts_q[s] <= '0;
      end else if (write) begin
        parts_q[s] <= update.parts;
      end else if (result_clear[s]) begin
        parts_q[s].open <= 1'b0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_q[s] <= 1'b0;
      end else if (zeroize_i) begin
        pending_q[s] <= 1'b0;
      end else if (finish || result_clear[s]) begin
        pending_q[s] <= finish;
      end
    end

    always_ff @(posedge clk_i) begin
      if (finish || zeroize_q) begin
        match_q[s] <= update.zero;
      end
    end
  end

  // Result selection: the fast compare first, then the lowest pending slot
  logic pending_any;
  logic [NUM_SLOTS-1:0] pending_lowest;
  chk_slot_t pending_slot;

  assign pending_any = |pending_q;
  assign pending_lowest = pending_q & (~pending_q + NUM_SLOTS'(1));

  always_comb begin
    pending_slot = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      pending_slot |= CHK_SLOT_W'(s) & {CHK_SLOT_W{pending_lowest[s]}};
    end
  end

  assign result_clear = fast_fire ? store_select : pending_lowest;

  assign result_valid_o = fast_fire || pending_any;
  assign result_slot_o = fast_fire ? fast_slot_q : pending_slot;
  assign result_match_o = fast_fire ? fast_match : |(match_q & pending_lowest);

  assign busy_o = pending_any || fast_valid_q || zeroize_q;

endmodule
