// Woodpecker-NoC AXI4 and APB4 types

package wp_axi_pkg;

  // Widths
  localparam int unsigned AXI_ADDR_W = wp_pkg::ADDR_W;
  localparam int unsigned INI_ID_W_AXI = wp_pkg::INI_ID_W;
  localparam int unsigned TGT_ID_W = 14;
  localparam int unsigned WIDE_DATA_W = 256;
  localparam int unsigned NARROW_DATA_W = 64;
  localparam int unsigned WIDE_STRB_W = WIDE_DATA_W / 8;
  localparam int unsigned NARROW_STRB_W = NARROW_DATA_W / 8;

  // Burst types
  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] BURST_WRAP = 2'b10;

  // Response codes
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // Address channels
  typedef struct packed {
    logic [INI_ID_W_AXI-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } ini_ax_t;

  typedef struct packed {
    logic [TGT_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } tgt_ax_t;

  // Write data
  typedef struct packed {
    logic [WIDE_DATA_W-1:0] data;
    logic [WIDE_STRB_W-1:0] strb;
    logic last;
  } w256_t;

  typedef struct packed {
    logic [NARROW_DATA_W-1:0] data;
    logic [NARROW_STRB_W-1:0] strb;
    logic last;
  } w64_t;

  // Write responses
  typedef struct packed {
    logic [INI_ID_W_AXI-1:0] id;
    logic [1:0] resp;
  } ini_b_t;

  typedef struct packed {
    logic [TGT_ID_W-1:0] id;
    logic [1:0] resp;
  } tgt_b_t;

  // Read data
  typedef struct packed {
    logic [INI_ID_W_AXI-1:0] id;
    logic [WIDE_DATA_W-1:0] data;
    logic [1:0] resp;
    logic last;
  } ini_r256_t;

  typedef struct packed {
    logic [INI_ID_W_AXI-1:0] id;
    logic [NARROW_DATA_W-1:0] data;
    logic [1:0] resp;
    logic last;
  } ini_r64_t;

  typedef struct packed {
    logic [TGT_ID_W-1:0] id;
    logic [WIDE_DATA_W-1:0] data;
    logic [1:0] resp;
    logic last;
  } tgt_r256_t;

  typedef struct packed {
    logic [TGT_ID_W-1:0] id;
    logic [NARROW_DATA_W-1:0] data;
    logic [1:0] resp;
    logic last;
  } tgt_r64_t;

  // Port bundles: req runs from the manager, rsp from the subordinate
  typedef struct packed {
    logic aw_valid;
    ini_ax_t aw;
    logic w_valid;
    w256_t w;
    logic b_ready;
    logic ar_valid;
    ini_ax_t ar;
    logic r_ready;
  } ini256_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic b_valid;
    ini_b_t b;
    logic ar_ready;
    logic r_valid;
    ini_r256_t r;
  } ini256_rsp_t;

  typedef struct packed {
    logic aw_valid;
    ini_ax_t aw;
    logic w_valid;
    w64_t w;
    logic b_ready;
    logic ar_valid;
    ini_ax_t ar;
    logic r_ready;
  } ini64_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic b_valid;
    ini_b_t b;
    logic ar_ready;
    logic r_valid;
    ini_r64_t r;
  } ini64_rsp_t;

  typedef struct packed {
    logic aw_valid;
    tgt_ax_t aw;
    logic w_valid;
    w256_t w;
    logic b_ready;
    logic ar_valid;
    tgt_ax_t ar;
    logic r_ready;
  } tgt256_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic b_valid;
    tgt_b_t b;
    logic ar_ready;
    logic r_valid;
    tgt_r256_t r;
  } tgt256_rsp_t;

  typedef struct packed {
    logic aw_valid;
    tgt_ax_t aw;
    logic w_valid;
    w64_t w;
    logic b_ready;
    logic ar_valid;
    tgt_ax_t ar;
    logic r_ready;
  } tgt64_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic b_valid;
    tgt_b_t b;
    logic ar_ready;
    logic r_valid;
    tgt_r64_t r;
  } tgt64_rsp_t;

  // Handshake bits of one subordinate port
  typedef struct packed {
    logic aw_valid;
    logic aw_ready;
    logic w_valid;
    logic w_ready;
    logic b_valid;
    logic b_ready;
    logic ar_valid;
    logic ar_ready;
    logic r_valid;
    logic r_ready;
  } handshake_t;

  // APB4
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  typedef struct packed {
    logic [APB_ADDR_W-1:0] paddr;
    logic [2:0] pprot;
    logic psel;
    logic penable;
    logic pwrite;
    logic [APB_DATA_W-1:0] pwdata;
    logic [APB_DATA_W/8-1:0] pstrb;
  } apb_req_t;

  typedef struct packed {
    logic pready;
    logic [APB_DATA_W-1:0] prdata;
    logic pslverr;
  } apb_rsp_t;

endpackage
