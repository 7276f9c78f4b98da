// Shared widths, types and constants of the router.
package okr_pkg;

  // SIZES
  localparam int unsigned FlitW = 256;
  localparam int unsigned NumVcs = 8;
  localparam int unsigned VcW = 3;
  localparam int unsigned MaxRows = 8;
  localparam int unsigned MaxCols = 8;
  localparam int unsigned RowW = 3;
  localparam int unsigned ColW = 3;
  localparam int unsigned MaxPorts = MaxRows * MaxCols;
  localparam int unsigned PortW = RowW + ColW;
  localparam int unsigned MaxPktFlits = 9;
  localparam int unsigned LenW = 4;
  localparam int unsigned TimeW = 10;
  localparam int unsigned DestW = 20;
  localparam int unsigned CheckW = 8;
  localparam int unsigned CreditCntW = 4;
  localparam int unsigned CongW = 3;

  // INPUT BUFFER
  localparam int unsigned IbufSlots = 256;
  localparam int unsigned SlotW = 8;
  localparam int unsigned IbufBanks = 4;
  localparam int unsigned BankW = 2;
  localparam int unsigned BankSlots = 64;
  localparam int unsigned BankIdxW = 6;
  localparam int unsigned VcReserve = 9;
  localparam int unsigned SharedSlots = IbufSlots - NumVcs * VcReserve;  // 184
  localparam int unsigned OccW = 9;  // holds 0 to 256
  localparam int unsigned NumQueues = NumVcs * MaxCols;  // (output VC, output column)
  localparam int unsigned QueueW = VcW + ColW;

  // ROW AND COLUMN BUFFERS
  localparam int unsigned VcDepth = 8;  // flits per VC in row and column buffers
  localparam int unsigned VcDepthW = 4;  // holds 0 to 8
  localparam int unsigned SwBufEntries = NumVcs * VcDepth;  // 64
  localparam int unsigned SwBufIdxW = 6;

  // ROUTE TABLES
  localparam int unsigned GroupEntries = 1024;
  localparam int unsigned SwitchEntries = 64;
  localparam int unsigned TermEntries = 64;
  localparam int unsigned TableIdxW = 10;
  localparam int unsigned EntryW = 14;  // valid, second-valid, two ports
  localparam int unsigned EccW = 6;
  localparam int unsigned CodeW = EntryW + EccW;
  localparam int unsigned RouteLatency = 5;

  // Hamming positions of the entry's data bits, skipping the powers of two
  localparam logic [EccW-2:0] SecdedDataPos[EntryW] = '{
      5'd3,
      5'd5,
      5'd6,
      5'd7,
      5'd9,
      5'd10,
      5'd11,
      5'd12,
      5'd13,
      5'd14,
      5'd15,
      5'd17,
      5'd18,
      5'd19
  };

  // CSR
  localparam int unsigned CsrAddrW = 18;  // byte address within the router
  localparam int unsigned CsrDataW = 32;
  localparam int unsigned CounterW = 32;
  localparam int unsigned TimeoutW = 16;
  localparam int unsigned CongThreshW = 10;
  localparam int unsigned NumCongThresh = 7;
  localparam int unsigned NumTrafficClasses = 4;
  localparam int unsigned WeightW = 8;
  localparam int unsigned DetailW = 16;

  // ENUMS
  typedef enum logic {
    BuildDragonfly = 1'b0,
    BuildClos      = 1'b1
  } build_e;

  // Dragonfly uses terminal, local and global. Clos uses down and up.
  typedef enum logic [1:0] {
    RoleTerminal = 2'd0,
    RoleLocal    = 2'd1,
    RoleGlobal   = 2'd2,
    RoleUp       = 2'd3
  } port_role_e;
  localparam port_role_e RoleDown = RoleTerminal;

  typedef enum logic [4:0] {
    CauseNone         = 5'd0,
    CauseHdrCheck     = 5'd1,
    CausePoison       = 5'd2,
    CauseOverlength   = 5'd3,
    CauseTruncation   = 5'd4,
    CauseBadVc        = 5'd5,
    CauseDestRange    = 5'd6,
    CauseFraming      = 5'd7,
    CauseLinkDown     = 5'd8,
    CauseOverrun      = 5'd9,
    CauseUnknownDest  = 5'd10,
    CauseTableUncorr  = 5'd11,
    CauseBadTurn      = 5'd12,
    CauseTableCorr    = 5'd13,
    CauseExcessCredit = 5'd14,
    CauseDrain        = 5'd15,
    CauseTxLinkDown   = 5'd16,
    CauseTxPortReset  = 5'd17,
    CauseDoubleAlloc  = 5'd18,
    CauseDoubleFree   = 5'd19,
    CauseLeak         = 5'd20
  } cause_e;
  localparam int unsigned NumCauses = 21;

  typedef enum logic [1:0] {
    TableGroup  = 2'd0,
    TableSwitch = 2'd1,
    TableTerm   = 2'd2
  } table_e;

  // LINK INTERFACE
  typedef struct packed {
    logic             valid;
    logic             first;
    logic             last;
    logic [VcW-1:0]   vc;
    logic             poison;
    logic [FlitW-1:0] data;
  } link_flit_t;

  typedef struct packed {
    logic                  valid;
    logic [VcW-1:0]        vc;
    logic [CreditCntW-1:0] count;
  } link_credit_t;

  // Header fields in the low bits of a first flit
  localparam int unsigned HdrFieldsW = 24;
  typedef struct packed {
    logic [CheckW-1:0] check;
    logic              ordered;
    logic [1:0]        tclass;
    logic              mclass;
    logic [DestW-1:0]  dest;
  } pkt_hdr_t;
  localparam int unsigned HdrW = $bits(pkt_hdr_t);

  // INTERNAL FLITS
  typedef struct packed {
    logic [RowW-1:0]  out_row;
    logic [ColW-1:0]  out_col;
    logic [VcW-1:0]   out_vc;
    logic             first;
    logic             last;
    logic [LenW-1:0]  len;
    logic [TimeW-1:0] arrival;
  } flit_side_t;

  typedef struct packed {
    logic             valid;
    flit_side_t       side;
    logic [FlitW-1:0] data;
  } int_flit_t;

  typedef struct packed {
    logic           valid;
    logic [VcW-1:0] vc;
  } vc_credit_t;

  // Descriptor handed over at release
  typedef struct packed {
    logic [RowW-1:0]  out_row;
    logic [ColW-1:0]  out_col;
    logic [VcW-1:0]   out_vc;
    logic [LenW-1:0]  len;
    logic [TimeW-1:0] arrival;
  } pkt_desc_t;

  // INGRESS TO INPUT BUFFER
  typedef struct packed {
    logic             valid;
    logic [VcW-1:0]   vc;
    logic             first;
    logic             last;
    logic [FlitW-1:0] data;
  } ibuf_wr_t;

  typedef struct packed {
    logic           valid;
    logic [VcW-1:0] vc;
    pkt_desc_t      desc;
  } ibuf_rel_t;

  typedef struct packed {
    logic           valid;
    logic [VcW-1:0] vc;
    logic           open;   // the open packet, else the oldest closed one
  } ibuf_disc_t;

  // ROUTE REQUEST AND RESULT
  typedef struct packed {
    logic           valid;
    logic [VcW-1:0] in_vc;
    pkt_hdr_t       hdr;
  } route_req_t;

  typedef struct packed {
    logic            valid;
    logic [VcW-1:0]  in_vc;
    logic            ok;
    logic [RowW-1:0] out_row;
    logic [ColW-1:0] out_col;
    logic [VcW-1:0]  out_vc;
    cause_e          cause;
  } route_rsp_t;

  typedef struct packed {
    logic                 valid;
    table_e               table_sel;
    logic [TableIdxW-1:0] index;
    logic [EntryW-1:0]    data;
  } table_wr_t;

  typedef struct packed {
    logic                 valid;
    table_e               table_sel;
    logic [TableIdxW-1:0] index;
  } table_rd_t;

  // CONFIGURATION
  typedef struct packed {
    logic                port_reset;
    port_role_e          role;
    logic [NumVcs-1:0]   legal_vcs;
    logic [DestW-1:0]    dest_limit;
    logic [7:0]          ds_reserve;
    logic [OccW-1:0]     ds_shared;
    logic [TimeoutW-1:0] wdog_timeout;
    logic [TimeoutW-1:0] open_timeout;
    logic [TimeoutW-1:0] leak_timeout;
    logic [NumVcs-1:0]   drain_clear;   // one-cycle pulse per VC
  } port_cfg_t;

  typedef struct packed {
    logic table_bank;  // active bank
    logic adaptive_en;
    logic [3:0] term_bits;
    logic [3:0] switch_bits;
    logic [9:0] my_group;
    logic [5:0] my_switch;
    logic [1:0] clos_level;
    logic [NumCongThresh-1:0][CongThreshW-1:0] cong_thresh;
    logic [CongW:0] df_bias;
    logic [NumTrafficClasses-1:0][WeightW-1:0] clos_weight;
    logic [CodeW-1:0] inject_mask;
    logic [MaxPorts-1:0][1:0] roles;  // every port's role, for the route units
  } glob_cfg_t;

  // EVENTS AND ERROR RECORDS
  // Every cause is driven by one unit only, so a tile merges unit events with OR.
  typedef logic [3:0] cnt_inc_t;
  typedef struct packed {
    cnt_inc_t [NumCauses-1:0] cause;
    logic                     rx_pkt;
    logic                     rx_flit;
    logic                     tx_pkt;
    logic                     tx_flit;
  } port_events_t;

  localparam int unsigned UnitLostW = 2;
  localparam int unsigned TileLostW = 5;  // four unit counts plus four refused records
  typedef logic [TileLostW-1:0] tile_lost_t;

  typedef struct packed {
    logic                 valid;
    cause_e               cause;
    logic [DetailW-1:0]   detail;
    logic [UnitLostW-1:0] lost;    // records the unit dropped in this cycle
  } err_rec_t;

  typedef struct packed {
    logic               valid;
    logic [PortW-1:0]   port;
    cause_e             cause;
    logic [DetailW-1:0] detail;
  } log_rec_t;

  // CSR TREE
  typedef struct packed {
    logic                valid;
    logic                write;
    logic                bcast;        // table write to every port
    logic [PortW-1:0]    port;
    logic                table_space;
    logic [12:0]         addr;         // byte offset within the port or table space
    logic [CsrDataW-1:0] wdata;
    logic [3:0]          strb;
  } csr_req_t;

  typedef struct packed {
    logic                valid;
    logic                err;
    logic [CsrDataW-1:0] rdata;
  } csr_rsp_t;

  // STATUS FROM A TILE
  typedef struct packed {
    logic              ready;
    logic              rx_session;
    logic              tx_session;
    logic [NumVcs-1:0] drain;
    logic [OccW-1:0]   occupancy;
    logic [OccW-1:0]   free_count;
    logic [OccW-1:0]   tx_credits_used;
    logic              tx_busy;
    logic              table_busy;
  } port_status_t;

  // FUNCTIONS
  // Header check: CRC-8, polynomial x^8 + x^2 + x + 1, initial value zero, over bits 23 to 0.
  function automatic logic [CheckW-1:0] hdr_check(input logic [HdrFieldsW-1:0] fields);
    logic [CheckW-1:0] crc;
    crc = '0;
    for (int i = HdrFieldsW - 1; i >= 0; i--) begin
      if (crc[CheckW-1] ^ fields[i]) begin
        crc = {crc[CheckW-2:0], 1'b0} ^ 8'h07;
      end else begin
        crc = {crc[CheckW-2:0], 1'b0};
      end
    end
    return crc;
  endfunction

endpackage
