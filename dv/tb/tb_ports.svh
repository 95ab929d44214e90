// ============================================================================
// tb_ports.svh : per-collar pin view and port slots
// ============================================================================

// ============================================================================
// Per-collar pin view
// ============================================================================

// The design numbers RAM and ROM collars and CAM collars apart. The
// testbench keeps one view per collar that holds the pins of both kinds, and
// the pins a collar does not have stay at zero in it.
typedef struct packed {
  sno_mem_port_t a;
  sno_mem_port_t b;
  sno_red_t      red;
  sno_cam_req_t  cam;
} tb_mem_req_t;

typedef struct packed {
  logic [DATA_W-1:0] rdata_a;
  logic [DATA_W-1:0] rdata_b;
  sno_cam_rsp_t      cam;
} tb_mem_rsp_t;

typedef struct packed {
  sno_fn_port_t a;
  sno_fn_port_t b;
  sno_cam_req_t cam;
} tb_fn_req_t;

// On a CAM collar gnt_a is the write grant and gnt_b the search grant
typedef struct packed {
  logic              gnt_a;
  logic              gnt_b;
  logic [DATA_W-1:0] rdata_a;
  logic [DATA_W-1:0] rdata_b;
  sno_cam_rsp_t      cam;
} tb_fn_rsp_t;

// ============================================================================
// Port slots
// ============================================================================

function automatic bit cam_kind(sno_cfg_t cfg, int unsigned gidx);
  return cfg.collar[gidx].port_type == PORT_CAM;
endfunction

// Slot of a collar among the collars of its own kind, in collar order
function automatic int unsigned slot_of(sno_cfg_t cfg, int unsigned gidx);
  int unsigned slot;
  slot = 0;
  for (int unsigned g = 0; g < gidx; g++) if (cam_kind(cfg, g) == cam_kind(cfg, gidx)) slot++;
  return slot;
endfunction

function automatic int unsigned kind_slots(sno_cfg_t cfg, bit cam);
  int unsigned count;
  count = 0;
  for (int unsigned g = 0; g < int'(cfg.num_ctrl) * int'(cfg.collars_per_ctrl); g++) begin
    if (cam_kind(cfg, g) == cam) count++;
  end
  return count;
endfunction

function automatic int unsigned mem_slots(sno_cfg_t cfg);
  return kind_slots(cfg, 1'b0);
endfunction

function automatic int unsigned cam_slots(sno_cfg_t cfg);
  return kind_slots(cfg, 1'b1);
endfunction

// ============================================================================
// Views of the slot ports
// ============================================================================

function automatic sno_fn_req_t mem_fn_req_pins(tb_fn_req_t view);
  sno_fn_req_t pins;
  pins.a = view.a;
  pins.b = view.b;
  return pins;
endfunction

function automatic tb_fn_rsp_t mem_fn_rsp_view(sno_fn_rsp_t pins);
  tb_fn_rsp_t view;
  view         = '0;
  view.gnt_a   = pins.gnt_a;
  view.gnt_b   = pins.gnt_b;
  view.rdata_a = pins.rdata_a;
  view.rdata_b = pins.rdata_b;
  return view;
endfunction

function automatic tb_fn_rsp_t cam_fn_rsp_view(sno_cam_fn_rsp_t pins);
  tb_fn_rsp_t view;
  view       = '0;
  view.gnt_a = pins.write_gnt;
  view.gnt_b = pins.search_gnt;
  view.cam   = pins.search;
  return view;
endfunction

function automatic tb_mem_req_t mem_req_view(sno_mem_req_t pins);
  tb_mem_req_t view;
  view     = '0;
  view.a   = pins.a;
  view.b   = pins.b;
  view.red = pins.red;
  return view;
endfunction

function automatic tb_mem_req_t cam_req_view(sno_cam_req_t pins);
  tb_mem_req_t view;
  view     = '0;
  view.cam = pins;
  return view;
endfunction

function automatic sno_mem_rsp_t mem_rsp_pins(tb_mem_rsp_t view);
  sno_mem_rsp_t pins;
  pins.rdata_a = view.rdata_a;
  pins.rdata_b = view.rdata_b;
  return pins;
endfunction
