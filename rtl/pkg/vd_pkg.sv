// =============================================================================
// vd_pkg.sv : controller geometry, commands and request structs
// =============================================================================

package vd_pkg;

  // ---------------------------------------------------------------------------
  // Build options
  // ---------------------------------------------------------------------------
`ifdef VD_BUILD_MIN
  localparam bit EccEnable = 1'b0;
  localparam bit ScrubEnable = 1'b0;
  localparam bit SelfRefresh = 1'b0;
  localparam bit SoftReorder = 1'b0;
`else
  localparam bit EccEnable = 1'b1;
  localparam bit ScrubEnable = 1'b1;
  localparam bit SelfRefresh = 1'b1;
  localparam bit SoftReorder = 1'b1;
`endif

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
`ifdef VD_PORTS4
  localparam int unsigned NumPorts = 4;
`else
  localparam int unsigned NumPorts = 8;
`endif
  localparam int unsigned NumRanks = 4;
  localparam int unsigned NumBankGroups = 4;
  localparam int unsigned BanksPerGroup = 4;
  localparam int unsigned NumBanks = NumBankGroups * BanksPerGroup;
  localparam int unsigned NumPhases = 4;
  localparam int unsigned RowWidth = 17;
  localparam int unsigned ColWidth = 10;
  localparam int unsigned LineColWidth = 7;  // col[9:3], one BL8 burst per line
  localparam int unsigned AddrWidth = 40;
  localparam int unsigned LineOffset = 6;  // 64-byte lines
  localparam int unsigned LineAddrWidth = AddrWidth - LineOffset;
  localparam int unsigned DataWidth = 64;
  localparam int unsigned EccWidth = 8;
  localparam int unsigned BeatWidth = DataWidth + EccWidth;
  localparam int unsigned BurstBeats = 8;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned LineWidth = LineBytes * 8;
  localparam int unsigned LineEccWidth = BurstBeats * BeatWidth;

  // ---------------------------------------------------------------------------
  // Buffers and queues
  // ---------------------------------------------------------------------------
  localparam int unsigned PortOutstanding = 32;
  localparam int unsigned BufLines = 64;
  localparam int unsigned SlotWidth = $clog2(BufLines);
  localparam int unsigned PoolDepth = 32;
  localparam int unsigned PoolIdxWidth = $clog2(PoolDepth);
  localparam int unsigned NumRmw = 16;  // entries 0..7 reserved per hard port, 8..15 shared
  localparam int unsigned RmwIdxWidth = $clog2(NumRmw);
  localparam int unsigned RmwSharedBase = NumPorts;

  // ---------------------------------------------------------------------------
  // Fixed pipeline delays, in controller cycles after the decision cycle
  // ---------------------------------------------------------------------------
  localparam int unsigned CmdDelay = 3;  // decision to DFI command phase
  localparam int unsigned WbufRdDelay = 2;  // write buffer read request to data
  localparam int unsigned WrLineDelay = 4;  // decision to encoded line at vd_dfi
  localparam int unsigned RmwStoreDelay = 2;  // last RMW beat at vd_dfi to stored in vd_dp

  // ---------------------------------------------------------------------------
  // Basic types
  // ---------------------------------------------------------------------------
  typedef logic [$clog2(NumPorts)-1:0] port_t;
  typedef logic [$clog2(NumRanks)-1:0] rank_t;
  typedef logic [1:0] bg_t;
  typedef logic [1:0] ba_t;
  typedef logic [3:0] bank_t;  // {bg, ba}
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [LineColWidth-1:0] lcol_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [1:0] phase_t;
  typedef logic [RmwIdxWidth-1:0] rmw_idx_t;
  typedef logic [LineAddrWidth-1:0] line_addr_t;
  typedef logic [3:0] qos_t;

  typedef enum logic [1:0] {
    RespOkay   = 2'b00,
    RespExOkay = 2'b01,
    RespSlvErr = 2'b10,
    RespDecErr = 2'b11
  } resp_e;

  // DRAM commands as decided by the back end
  typedef enum logic [3:0] {
    CmdNop  = 4'd0,
    CmdAct  = 4'd1,
    CmdPre  = 4'd2,
    CmdPrea = 4'd3,
    CmdRd   = 4'd4,
    CmdWr   = 4'd5,
    CmdRef  = 4'd6,
    CmdZqcs = 4'd7,
    CmdZqcl = 4'd8,
    CmdMrs  = 4'd9,
    CmdPde  = 4'd10,  // CKE low, power-down entry
    CmdPdx  = 4'd11,  // CKE high, power-down exit
    CmdSre  = 4'd12,  // REF with CKE low
    CmdSrx  = 4'd13   // CKE high, self-refresh exit
  } cmd_e;

  // Request types of the latency analysis
  typedef enum logic [1:0] {
    ReqOpenRd  = 2'd0,
    ReqCloseRd = 2'd1,
    ReqOpenWr  = 2'd2,
    ReqCloseWr = 2'd3
  } req_type_e;

  // ---------------------------------------------------------------------------
  // Port to map: one 64-byte line
  // ---------------------------------------------------------------------------
  typedef struct packed {
    line_addr_t addr;
    logic       write;
    logic       partial;  // write with some strobes clear
    slot_t      slot;     // read or write buffer slot
    qos_t       qos;
  } line_req_t;

  // Map to port: line refused without a DRAM access
  typedef struct packed {
    logic  valid;
    logic  write;
    slot_t slot;
  } line_rej_t;

  // ---------------------------------------------------------------------------
  // Map to back end: decoded line
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic  write;
    logic  partial;
    port_t port;
    slot_t slot;
    qos_t  qos;
    rank_t rank;
    bg_t   bg;
    ba_t   ba;
    row_t  row;
    lcol_t col;
  } dram_req_t;

  // ---------------------------------------------------------------------------
  // Data-path tag carried by every CAS
  // ---------------------------------------------------------------------------
  typedef struct packed {
    port_t    port;
    slot_t    slot;
    logic     rmw;      // read: old line into RMW entry; write: merge with it
    rmw_idx_t rmw_idx;
    logic     scrub;    // patrol scrub access, no port involved
  } cas_tag_t;

  // Candidate offered to the arbiter by a front end
  typedef struct packed {
    logic     valid;
    cmd_e     cmd;    // CmdPre, CmdAct, CmdRd or CmdWr
    rank_t    rank;
    bg_t      bg;
    ba_t      ba;
    row_t     row;
    lcol_t    col;
    cas_tag_t tag;
  } cand_t;

  // Source of an issued command
  typedef enum logic [1:0] {
    SrcHard  = 2'd0,  // id is the requestor (port)
    SrcSoft  = 2'd1,  // id is the pool entry
    SrcMaint = 2'd2,  // refresh, power, init or commit
    SrcScrub = 2'd3   // patrol scrubber in a refresh slot, tag.scrub set
  } src_e;

  // Command decided by the back end in one controller cycle
  typedef struct packed {
    logic                    valid;
    cmd_e                    cmd;
    phase_t                  phase;
    rank_t                   rank;
    bg_t                     bg;
    ba_t                     ba;
    row_t                    row;    // row for ACT, address bits for MRS
    lcol_t                   col;
    cas_tag_t                tag;
    src_e                    src;
    logic [PoolIdxWidth-1:0] id;
  } issue_t;

  // Decision of one cycle, as the consumers take it from the issue register
  // The fields after ack decode the decision for consumers that read it
  // early in their cycle: each is loaded from the arbiter's choice, which it
  // knows before the decided command is assembled.
  typedef struct packed {
    issue_t                   cas;
    issue_t                   pa;
    logic [NumRanks-1:0]      ack;        // maintenance request of the rank taken
    logic [NumRanks-1:0]      bank_cmd;   // PRE, ACT or PREA of the rank decided
    logic [NumRanks-1:0]      low_enter;  // that request was a PDE or SRE
    logic [NumRanks-1:0]      low_exit;   // that request was a PDX or SRX
    logic [NumRanks-1:0][1:0] soft_slot;  // soft CAS taken from the rank's CAS slot k
  } issued_t;

  // Consumer groups, each with its own copy of the issue register
  typedef enum logic [2:0] {
    CopyHcmd = 3'd0,
    CopySoft = 3'd1,
    CopyDp   = 3'd2,
    CopyRef  = 3'd3,
    CopyPwr  = 3'd4,
    CopyDfi  = 3'd5,
    CopyPool = 3'd6
  } issue_copy_e;

  localparam int unsigned NumIssueCopies = 7;

  // Maintenance command request for one rank
  typedef struct packed {
    logic valid;
    cmd_e cmd;
    bg_t  bg;
    ba_t  ba;
    row_t row;
  } maint_req_t;

  // ---------------------------------------------------------------------------
  // Data path
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic  valid;
    port_t port;
    slot_t slot;
  } wbuf_rd_t;

  typedef struct packed {
    logic [LineWidth-1:0] data;
    logic [LineBytes-1:0] strb;
  } wbuf_data_t;

  // Completed read line into a port's read buffer
  typedef struct packed {
    logic                 valid;
    port_t                port;
    slot_t                slot;
    resp_e                resp;
    logic [LineWidth-1:0] data;
  } rd_fill_t;

  // Completed write line
  typedef struct packed {
    logic  valid;
    port_t port;
    slot_t slot;
    resp_e resp;
  } wr_cpl_t;

  // Old line of an RMW stored, or its read failed
  typedef struct packed {
    logic     valid;
    rmw_idx_t idx;
    logic     uncorrectable;
  } rmw_done_t;

  // Whole burst on the DFI side, beat 0 in the low bits
  typedef struct packed {
    logic                    valid;
    logic [LineEccWidth-1:0] data;
  } dfi_line_t;

  // ---------------------------------------------------------------------------
  // Logs and events
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                 valid;
    port_t                port;
    logic                 write;
    logic [AddrWidth-1:0] addr;
  } decerr_log_t;

  typedef struct packed {
    logic                valid;
    logic                uncorrectable;
    rank_t               rank;
    bg_t                 bg;
    ba_t                 ba;
    row_t                row;
    lcol_t               col;
    logic [2:0]          beat;
    logic [EccWidth-1:0] syndrome;
  } ecc_log_t;

  typedef struct packed {
    logic        valid;
    port_t       port;
    req_type_e   kind;
    logic [15:0] cycles;
  } lat_event_t;

endpackage
