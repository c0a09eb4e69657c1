// vtm_qr_bank_rd: the compute stages' read ports of the shared register bank, one per bank slot
//   (part of the stage controllers and operand multiplexer banks).
// Function: each requester (a stage slot of S2, S3 or S4, or the output controller) presents the
//   operation its sequencer offers and the bank slot of its tile, one-hot from a register of its
//   own (so that the requester's other uses of its slot index add no load to this path). At most
//   one requester is active per bank slot (a tile issues in one stage at a time: the next stage's
//   slot becomes active in the cycle the previous one hands the tile over), so each bank slot
//   selects that requester's operation (one-hot AND-OR) and reads the one column it names: the
//   column goes to every stage, which takes the column of the bank slot it issues for, and its word
//   tags are compared with the operation's pass (an IM operation reads (Re, Im) of its row, an RE
//   operation one part of rows row .. row + LANES[r] - 1); each requester gets its bank slot's
//   answer. A stage thus selects among BANK_SLOTS columns instead of every column of every slot.
//   The output controller is a requester too (its tile's stage requesters are idle by then): it
//   takes the column and its tags and makes its own check of which words are final.
// Latency: combinational. Handshakes: none.
module vtm_qr_bank_rd
  import vtm_pkg::*;
  import vtm_qr_pkg::*;
#(
    parameter int unsigned REQS             = 8,
    parameter int unsigned BANK_SLOTS       = QR_BANK_SLOTS,
    // Rows an RE operation of requester r reads (its stage's processor lanes)
    parameter int unsigned LANES     [REQS] = '{default: 2}
) (
    // Requests: the stage slot is active and its sequencer offers an operation
    input  logic         [      REQS-1:0]                                    req_valid_i,
    input  logic         [      REQS-1:0][BANK_SLOTS-1:0]                    req_slot_i,
    input  vtm_qr_op_t   [      REQS-1:0]                                    req_op_i,
    // Register bank: words and word tags
    input  vtm_qr_mat_t  [BANK_SLOTS-1:0]                                    bank_mat_i,
    input  vtm_qr_tags_t [BANK_SLOTS-1:0]                                    bank_tags_i,
    // The words the operation reads carry its pass's tag
    output logic         [      REQS-1:0]                                    req_ok_o,
    // Per bank slot, the column its active requester's operation reads, and its word tags
    output vtm_qr_cw_t   [BANK_SLOTS-1:0][    NR_MAX-1:0]                    col_o,
    output logic         [BANK_SLOTS-1:0][    NR_MAX-1:0][1:0][QR_TAG_W-1:0] col_tags_o
);

  if ((REQS < 1) || (BANK_SLOTS > QR_SLOT_MAX)) begin : gen_check
    $error("vtm_qr_bank_rd: REQS must be at least 1 and BANK_SLOTS at most QR_SLOT_MAX");
  end
  for (genvar r = 0; r < REQS; r++) begin : gen_lanes_check
    if ((LANES[r] < 2) || (LANES[r] > NR_MAX)) begin : gen_err
      $error("vtm_qr_bank_rd: LANES must be 2 .. NR_MAX");
    end
  end

  // Rows of an RE operation from its pivot row, per requester.
  function automatic logic [REQS-1:0][NR_MAX-1:0] lane_masks();
    logic [REQS-1:0][NR_MAX-1:0] m;
    for (int unsigned r = 0; r < REQS; r++) begin
      m[r] = NR_MAX'(unsigned'((1 << LANES[r]) - 1));
    end
    return m;
  endfunction

  localparam logic [REQS-1:0][NR_MAX-1:0] LaneMask = lane_masks();

  logic [BANK_SLOTS-1:0][REQS-1:0] sel;
  logic [BANK_SLOTS-1:0]           slot_ok;

  always_comb begin
    for (int unsigned b = 0; b < BANK_SLOTS; b++) begin
      for (int unsigned r = 0; r < REQS; r++) begin
        sel[b][r] = req_valid_i[r] && req_slot_i[r][b];
      end
    end
  end

  for (genvar b = 0; b < BANK_SLOTS; b++) begin : gen_slot
    vtm_qr_op_t                                   op;
    logic       [  NR_MAX-1:0]                    lanes;
    logic       [  NR_MAX-1:0][1:0][QR_TAG_W-1:0] col_tags;
    logic       [QR_TAG_W-1:0]                    want;

    // The active requester's operation (sel[b] is one-hot or zero).
    always_comb begin
      op    = '0;
      lanes = '0;
      for (int unsigned r = 0; r < REQS; r++) begin
        if (sel[b][r]) begin
          op    = op | req_op_i[r];
          lanes = lanes | LaneMask[r];
        end
      end
    end

    assign col_tags      = bank_tags_i[b][op.col];
    assign col_o[b]      = bank_mat_i[b][op.col];
    assign col_tags_o[b] = col_tags;
    assign want          = op.pass;

    always_comb begin
      slot_ok[b] = 1'b1;
      if (op.kind == QR_OP_IM) begin
        slot_ok[b] = (col_tags[op.row][0] == want) && (col_tags[op.row][1] == want);
      end else begin
        for (int unsigned k = 0; k < NR_MAX; k++) begin
          if (lanes[k] && (col_tags[op.row+QR_ROW_W'(k)][op.part] != want)) begin
            slot_ok[b] = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < REQS; r++) begin
      req_ok_o[r] = |(slot_ok & req_slot_i[r]);
    end
  end

endmodule
