// ============================================================================
// sno_net_rx.sv : ring packet receiver and framing checks
// ============================================================================

module sno_net_rx #(
    parameter sno_pkg::sno_cfg_t CFG    = sno_pkg::SNO_CFG_DEFAULT,
    parameter bit                NODE   = 1'b0,
    parameter int unsigned       IDX    = 0,
    parameter int unsigned       WORD_W = sno_pkg::FLIT_W
) (
    input  logic                           clk_i,
    input  logic                           rst_n_i,
    input  logic                           valid_i,
    input  logic                           sop_i,
    input  logic                           eop_i,
    input  logic [    sno_pkg::FLIT_W-1:0] data_i,
    input  logic                           match_i,
    output logic [                    2:0] ptype_o,
    output logic [    sno_pkg::CTRL_W-1:0] node_o,
    output logic [     sno_pkg::SEQ_W-1:0] seq_o,
    output logic                           retry_o,
    output logic [             WORD_W-1:0] word_o,
    output logic [sno_pkg::REG_DATA_W-1:0] data_o,
    output logic                           forward_o,
    output logic                           good_o,
    output logic                           bad_crc_o,
    output logic [                    1:0] drops_o
);

  import sno_pkg::*;

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int unsigned NODES = int'(CFG.num_ctrl);
  localparam logic [CTRL_W-1:0] SELF = CTRL_W'(IDX);
  localparam int unsigned INDEX_W = 3;
  localparam logic [INDEX_W-1:0] INDEX_MAX = '1;
  localparam int unsigned HALF_W = REG_DATA_W / 2;
  localparam logic [2:0] RETRY_MASK = 3'(1 << HDR_RETRY_BIT);

  // Requests may carry the retry flag, responses carry no flag at all
  localparam logic [2:0] RESERVED_FREE = NODE ? RETRY_MASK : 3'b000;

  function automatic logic [LEN_W-1:0] payload_len(logic [2:0] ptype);
    case (ptype)
      PKT_READ:  return LEN_READ;
      PKT_WRITE: return LEN_WRITE;
      PKT_RESP:  return LEN_RESP;
      default:   return '0;
    endcase
  endfunction

  function automatic logic known_type(logic [2:0] ptype);
    if (NODE) return ptype == PKT_READ || ptype == PKT_WRITE;
    return ptype == PKT_READ || ptype == PKT_WRITE || ptype == PKT_RESP;
  endfunction

  // ==========================================================================
  // Header and payload capture
  // ==========================================================================

  sno_pkt_hdr_t               rx_in_header;
  logic         [        2:0] rx_ptype_q;
  logic         [ CTRL_W-1:0] rx_node_q;
  logic         [  SEQ_W-1:0] rx_seq_q;
  logic         [  LEN_W-1:0] rx_len_q;
  logic         [        2:0] rx_reserved_q;
  logic                       rx_open_q;
  logic                       rx_claim_q;
  logic                       rx_claimed;
  logic         [INDEX_W-1:0] rx_index_q;
  logic         [INDEX_W-1:0] rx_index;
  logic         [ WORD_W-1:0] rx_word_q;
  logic         [ HALF_W-1:0] rx_low_q;
  logic         [ HALF_W-1:0] rx_high_q;
  logic         [ FLIT_W-1:0] rx_crc;
  logic                       for_node;
  logic                       claim_new;

  assign rx_in_header = sno_pkt_hdr_t'(data_i);
  assign rx_index = (rx_index_q == INDEX_MAX) ? INDEX_MAX : rx_index_q + INDEX_W'(1);

  // A node claims its own packets, and requests for a node that does not
  // exist stop at the first node. The master claims every packet.
  assign for_node = rx_in_header.node == SELF
      || (int'(rx_in_header.node) >= int'(NODES) && rx_in_header.ptype != PKT_RESP);
  assign claim_new = !NODE || for_node;
  assign rx_claimed = !NODE || rx_claim_q;

  sno_net_crc u_rx_crc (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .valid_i(valid_i),
      .first_i(sop_i),
      .data_i (data_i),
      .crc_o  (rx_crc)
  );

  // The node clears the data halves on every header, so a read passes zero
  // write data to the register port.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rx_open_q     <= 1'b0;
      rx_claim_q    <= 1'b0;
      rx_index_q    <= '0;
      rx_ptype_q    <= '0;
      rx_node_q     <= '0;
      rx_seq_q      <= '0;
      rx_len_q      <= '0;
      rx_reserved_q <= '0;
      rx_word_q     <= '0;
      rx_low_q      <= '0;
      rx_high_q     <= '0;
    end else if (!valid_i) begin
      rx_open_q <= 1'b0;
    end else if (sop_i) begin
      rx_open_q     <= !eop_i;
      rx_claim_q    <= claim_new;
      rx_index_q    <= '0;
      rx_ptype_q    <= rx_in_header.ptype;
      rx_node_q     <= rx_in_header.node;
      rx_seq_q      <= rx_in_header.seq;
      rx_len_q      <= rx_in_header.len;
      rx_reserved_q <= rx_in_header.reserved;
      if (NODE) begin
        rx_low_q  <= '0;
        rx_high_q <= '0;
      end
    end else if (rx_open_q) begin
      rx_open_q  <= !eop_i;
      rx_index_q <= rx_index;
      if (rx_claimed) begin
        case (rx_index)
          3'd1:    rx_word_q <= data_i[WORD_W-1:0];
          3'd2:    rx_low_q <= data_i;
          3'd3:    rx_high_q <= data_i;
          default: ;
        endcase
      end
    end
  end

  // ==========================================================================
  // Packet checks on its last flit
  // ==========================================================================

  logic rx_unterminated;
  logic rx_lone;
  logic rx_single;
  logic rx_end;
  logic rx_well_formed;
  logic rx_crc_good;
  logic rx_good;

  assign rx_unterminated = rx_open_q && rx_claimed && (!valid_i || sop_i);
  assign rx_lone = valid_i && !sop_i && !rx_open_q;
  assign rx_single = valid_i && sop_i && eop_i && claim_new;
  assign rx_end = valid_i && !sop_i && eop_i && rx_open_q && rx_claimed;

  assign rx_well_formed = known_type(
      rx_ptype_q
  ) && rx_len_q == payload_len(
      rx_ptype_q
  ) && (rx_reserved_q & ~RESERVED_FREE) == '0 && rx_index == INDEX_W'(payload_len(
      rx_ptype_q
  )) + INDEX_W'(1);
  assign rx_crc_good = rx_crc == data_i;
  assign rx_good = rx_end && rx_well_formed && match_i && rx_crc_good;

  // Everything that is not a good packet for this receiver is dropped, one
  // count for each lone flit and one for each packet
  always_comb begin
    drops_o = '0;
    if (rx_unterminated) drops_o = drops_o + 2'd1;
    if (rx_lone || rx_single) drops_o = drops_o + 2'd1;
    if (rx_end && !rx_good) drops_o = drops_o + 2'd1;
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign ptype_o   = rx_ptype_q;
  assign node_o    = rx_node_q;
  assign seq_o     = rx_seq_q;
  assign retry_o   = rx_reserved_q[HDR_RETRY_BIT];
  assign word_o    = rx_word_q;
  assign data_o    = {rx_high_q, rx_low_q};
  assign forward_o = valid_i && (sop_i ? !claim_new : rx_open_q && !rx_claimed);
  assign good_o    = rx_good;
  assign bad_crc_o = rx_end && rx_well_formed && match_i && !rx_crc_good;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  initial begin
    assert (NODES >= 1 && NODES <= MAX_CTRL && (!NODE || IDX < NODES))
    else $fatal(1, "sno_net_rx: IDX %0d outside num_ctrl %0d", IDX, NODES);
  end

`endif

endmodule
