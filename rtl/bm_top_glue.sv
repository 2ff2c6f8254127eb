// Reset synchronizer and gates between the units of the top level: the busy and idle inputs of
// control and the select of the MAC engine's read beats. They sit in this module so that the
// layout of the units covers them and the top holds only wiring.
module bm_top_glue
  import bm_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no,

    // unit status
    input  logic                     trk_ctrl_idle_i,
    input  logic                     ctr_ctrl_busy_i,
    input  logic                     pad_ctrl_busy_i,
    input  logic                     mac_ctrl_busy_i,
    input  logic                     cache_ctrl_idle_i,
    input  logic                     mem_ctrl_eng_idle_i,
    input  logic                     tree_ctrl_busy_i,
    input  logic                     seq_ctrl_busy_i,
    output logic [NUM_BUSY_SRCS-1:0] unit_ctrl_busy_o,
    output logic                     eng_ctrl_idle_o,

    // MAC read beats
    input  logic                                    mem_data_r_valid_i,
    input  logic                                    mem_data_r_pass_i,
    input  chk_slot_t                               mem_data_r_slot_i,
    input  logic                                    mem_seq_r_valid_i,
    input  logic      [$clog2(NUM_REENC_SLOTS)-1:0] mem_seq_r_index_i,
    output logic                                    mem_mac_rbeat_valid_o,
    output chk_slot_t                               mem_mac_rbeat_slot_o
);

  // Unit reset
  bm_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_no)
  );

  // Busy inputs for idle detection
  assign unit_ctrl_busy_o[BUSY_SRC_TRACKER] = !trk_ctrl_idle_i;
  assign unit_ctrl_busy_o[BUSY_SRC_CTR] = ctr_ctrl_busy_i;
  assign unit_ctrl_busy_o[BUSY_SRC_PAD] = pad_ctrl_busy_i;
  assign unit_ctrl_busy_o[BUSY_SRC_MAC] = mac_ctrl_busy_i;
  assign unit_ctrl_busy_o[BUSY_SRC_CACHE] = !cache_ctrl_idle_i;
  assign unit_ctrl_busy_o[BUSY_SRC_MEM] = !mem_ctrl_eng_idle_i;
  assign unit_ctrl_busy_o[BUSY_SRC_TREE] = tree_ctrl_busy_i;
  assign unit_ctrl_busy_o[BUSY_SRC_REENC] = seq_ctrl_busy_i;

  // A mode change may finish only once the cache, the tree engine and the sequencer have drained
  // their own traffic as well.
  assign eng_ctrl_idle_o = mem_ctrl_eng_idle_i && cache_ctrl_idle_i && !ctr_ctrl_busy_i
      && !tree_ctrl_busy_i && !seq_ctrl_busy_i;

  // Ciphertext beats of protected line reads go straight from the downstream R channel into
  // the multiplier, so the tag compare finishes one cycle after the last beat. The sequencer's
  // line reads arrive on the engine side of the memory port and are checked in its own slots.
  // Both carry the m_axi R data and beat count and never share a cycle, so only the valid and the
  // slot are muxed.
  assign mem_mac_rbeat_valid_o = (mem_data_r_valid_i && !mem_data_r_pass_i) || mem_seq_r_valid_i;
  assign mem_mac_rbeat_slot_o = mem_seq_r_valid_i
      ? chk_slot_t'(CHK_SLOT_REENC_BASE) + chk_slot_t'(mem_seq_r_index_i)
      : mem_data_r_slot_i;

endmodule
