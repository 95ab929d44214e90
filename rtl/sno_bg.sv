// ============================================================================
// sno_bg.sv : background word from a data descriptor
// ============================================================================

module sno_bg (
    input  sno_pkg::sno_desc_t                        desc_i,
    input  logic               [sno_pkg::WIDTH_W-1:0] width_i,
    input  logic                                      mirror_i,
    output logic               [ sno_pkg::DATA_W-1:0] data_o,
    output logic               [ sno_pkg::DATA_W-1:0] expect_o,
    output logic               [ sno_pkg::DATA_W-1:0] mask_o
);

  import sno_pkg::*;

  localparam int unsigned BIT_INDEX_W = $clog2(DATA_W);

  // The origin and CAM bits act in the collar and comparator only.
  logic unused_desc;

  assign unused_desc = ^{desc_i.origin, desc_i.cam_valid, desc_i.cam_mode, desc_i.cam_flip};

  // Mirrored half and valid bits
  logic [WIDTH_W-1:0] half_width;
  logic [ DATA_W-1:0] in_width;
  logic [ DATA_W-1:0] mirrored;

  assign half_width = width_i >> 1;

  always_comb begin
    for (int unsigned b = 0; b < DATA_W; b++) begin
      in_width[b] = (WIDTH_W + 1)'(b) < {1'b0, width_i};
      mirrored[b] = mirror_i && desc_i.mirror_en && ((WIDTH_W + 1)'(b) < {1'b0, half_width});
    end
  end

  // Intra-word pattern k selects bit k-1 of the bit index.
  localparam int unsigned INTRA_SEL_W = $clog2(INTRA_MAX);

  logic                   intra_on;
  logic [INTRA_SEL_W-1:0] intra_select;

  assign intra_on     = desc_i.intra_k != '0 && desc_i.intra_k <= 4'(INTRA_MAX);
  assign intra_select = INTRA_SEL_W'(desc_i.intra_k - 4'd1);

  // Write mask pattern
  always_comb begin
    for (int unsigned b = 0; b < DATA_W; b++) begin
      if (desc_i.transp) begin
        mask_o[b] = in_width[b];
      end else begin
        case (desc_i.wmask)
          WMASK_EVEN: mask_o[b] = in_width[b] && (b % 2 == 0);
          WMASK_ODD:  mask_o[b] = in_width[b] && (b % 2 == 1);
          default:    mask_o[b] = in_width[b];
        endcase
      end
    end
  end

  // Pattern per bit
  always_comb begin
    logic                   column_parity;
    logic                   intra_bit;
    logic                   pattern;
    logic                   flip;
    logic [BIT_INDEX_W-1:0] bit_index;
    for (int unsigned b = 0; b < DATA_W; b++) begin
      column_parity = desc_i.col_parity ^ mirrored[b];
      bit_index     = BIT_INDEX_W'(b);
      intra_bit     = intra_on && bit_index[intra_select];
      case (desc_i.bg)
        BG_CHECKER:     pattern = desc_i.row_parity ^ column_parity;
        BG_INV_CHECKER: pattern = ~(desc_i.row_parity ^ column_parity);
        BG_ROW_STRIPE:  pattern = desc_i.row_parity;
        BG_COL_STRIPE:  pattern = column_parity;
        BG_INTRA:       pattern = intra_bit;
        default:        pattern = 1'b0;
      endcase

      // Transparent flip mask F
      case (desc_i.bg)
        BG_SOLID: flip = 1'b1;
        BG_INTRA: flip = intra_bit;
        default:  flip = 1'b0;
      endcase

      if (desc_i.transp) begin
        data_o[b]   = in_width[b] & flip & desc_i.invert;
        expect_o[b] = data_o[b];
      end else begin
        data_o[b]   = in_width[b] & (pattern ^ desc_i.invert);
        expect_o[b] = in_width[b] & (pattern ^ (desc_i.invert & mask_o[b]));
      end
    end
  end

endmodule
