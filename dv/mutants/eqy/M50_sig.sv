// ============================================================================
// M50_sig.sv : SIG_EXPECT tables of seven builds, side by side
// ============================================================================

module M50_sig
  import sno_pkg::*;
#(
    localparam int unsigned BUILDS = 7
) (
    input  logic                                        clk_i,
    input  logic                                        rst_n_i,
    input  logic [BUILDS-1:0]                           we_i,
    input  logic [BUILDS-1:0]                           re_i,
    input  logic [BUILDS-1:0][            COLLAR_W-1:0] entry_i,
    input  logic [BUILDS-1:0][                     2:0] word_i,
    input  logic [BUILDS-1:0][          REG_DATA_W-1:0] wdata_i,
    output logic [BUILDS-1:0][          MISR_MAX_W-1:0] entry_o,
    output logic [BUILDS-1:0][MAX_COLLARS_PER_CTRL-1:0] valid_o,
    input  logic [BUILDS-1:0]                           running_i,
    input  logic [BUILDS-1:0][            COLLAR_W-1:0] collar_i
);

  localparam sno_cfg_t BUILD[BUILDS] = '{
      SNO_CFG_DEFAULT,
      SNO_CFG_MAX,
      SNO_CFG_EDGE,
      SNO_CFG_ROM,
      SNO_CFG_CAM,
      SNO_CFG_RING,
      SNO_CFG_MIN
  };

  for (genvar build = 0; build < BUILDS; build++) begin : g_build
    sno_ctrl_sig #(
        .CFG(BUILD[build])
    ) u_sig (
        .clk_i    (clk_i),
        .rst_n_i  (rst_n_i),
        .we_i     (we_i[build]),
        .re_i     (re_i[build]),
        .entry_i  (entry_i[build]),
        .word_i   (word_i[build]),
        .wdata_i  (wdata_i[build]),
        .entry_o  (entry_o[build]),
        .valid_o  (valid_o[build]),
        .running_i(running_i[build]),
        .collar_i (collar_i[build])
    );
  end

endmodule
