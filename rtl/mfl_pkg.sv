// Types and build parameter sets shared by every unit of the load-store unit.
package mfl_pkg;

  // BUILD PARAMETER SETS
  typedef struct packed {
    int unsigned load_pipes;
    int unsigned lq_entries;
    int unsigned sq_entries;
    int unsigned l1d_ways;
    int unsigned mshrs;
    int unsigned wb_buffers;
    int unsigned csb_entries;
  } build_cfg_t;

  localparam build_cfg_t CFG_LARGE = '{
      load_pipes: 2,
      lq_entries: 64,
      sq_entries: 48,
      l1d_ways: 8,
      mshrs: 16,
      wb_buffers: 2,
      csb_entries: 8
  };

  localparam build_cfg_t CFG_SMALL = '{
      load_pipes: 1,
      lq_entries: 16,
      sq_entries: 12,
      l1d_ways: 4,
      mshrs: 4,
      wb_buffers: 2,
      csb_entries: 8
  };

`ifdef MFL_BUILD_SMALL
  localparam build_cfg_t BUILD_CFG = CFG_SMALL;
`else
  localparam build_cfg_t BUILD_CFG = CFG_LARGE;
`endif

  // COMMON WIDTHS
  localparam int XLEN = 64;
  localparam int VA_W = 64;
  localparam int PA_W = 56;
  localparam int PAGE_OFFSET_W = 12;
  localparam int PPN_W = PA_W - PAGE_OFFSET_W;
  localparam int VPN_W = VA_W - PAGE_OFFSET_W;
  localparam int PAGE_HINT_W = 8;  // low VPN bits kept with a store address
  localparam int GPA_W = 50;  // guest physical address, Sv48x4
  localparam int HTVAL_W = GPA_W - 2;  // GPA[49:2]
  localparam int LINE_BYTES = 64;
  localparam int LINE_OFFSET_W = 6;
  localparam int LINE_ADDR_W = PA_W - LINE_OFFSET_W;
  localparam int DWORD_BYTES = 8;
  localparam int DWORD_OFFSET_W = 3;
  localparam int DWORD_ADDR_W = PA_W - DWORD_OFFSET_W;
  localparam int L1D_SETS = 64;
  localparam int SET_IDX_W = 6;
  localparam int L1D_BANKS = 8;
  localparam int BANK_IDX_W = 3;
  localparam int TAG_W = PA_W - PAGE_OFFSET_W;
  localparam int LINE_W = LINE_BYTES * 8;
  localparam int BEAT_W = 256;
  localparam int BEATS_PER_LINE = LINE_W / BEAT_W;
  localparam int ALLOC_LANES = 4;
  localparam int RETIRE_LANES = 4;
  localparam int ROB_ID_W_DEFAULT = 9;
  localparam int PREG_W_DEFAULT = 8;
  localparam int IMM_W = 12;
  localparam int CAUSE_W = 5;

  // STORE-SET PREDICTOR
  localparam int SSIT_ENTRIES = 1024;
  localparam int SSIT_IDX_W = 10;
  localparam int SSID_W = 6;
  localparam int LFST_ENTRIES = 64;
  localparam int SSIT_CLEAR_PERIOD_W = 20;  // valid bits cleared every 2^20 cycles

  // MICRO-OP KINDS
  typedef enum logic [2:0] {
    UOP_LOAD  = 3'd0,
    UOP_STA   = 3'd1,
    UOP_STD   = 3'd2,
    UOP_LR    = 3'd3,
    UOP_SC    = 3'd4,
    UOP_AMO   = 3'd5,
    UOP_FENCE = 3'd6
  } uop_kind_e;

  // ACCESS SIZE AND LOAD EXTENSION
  typedef enum logic [1:0] {
    SIZE_B = 2'd0,
    SIZE_H = 2'd1,
    SIZE_W = 2'd2,
    SIZE_D = 2'd3
  } mem_size_e;

  typedef enum logic [1:0] {
    EXT_ZERO   = 2'd0,
    EXT_SIGN   = 2'd1,
    EXT_NANBOX = 2'd2
  } load_ext_e;

  // EXCEPTION CAUSES (RISC-V mcause values)
  typedef enum logic [CAUSE_W-1:0] {
    EXC_LOAD_MISALIGNED  = 5'd4,
    EXC_LOAD_ACCESS      = 5'd5,
    EXC_STORE_MISALIGNED = 5'd6,
    EXC_STORE_ACCESS     = 5'd7,
    EXC_LOAD_PAGE        = 5'd13,
    EXC_STORE_PAGE       = 5'd15,
    EXC_LOAD_GUEST       = 5'd21,
    EXC_STORE_GUEST      = 5'd23
  } exc_cause_e;

  // AMO FUNCTIONS
  typedef enum logic [3:0] {
    AMO_SWAP = 4'd0,
    AMO_ADD  = 4'd1,
    AMO_XOR  = 4'd2,
    AMO_AND  = 4'd3,
    AMO_OR   = 4'd4,
    AMO_MIN  = 4'd5,
    AMO_MAX  = 4'd6,
    AMO_MINU = 4'd7,
    AMO_MAXU = 4'd8
  } amo_func_e;

  // L2 CHANNEL OPCODES
  typedef enum logic [1:0] {
    A_READ_SHARED = 2'd0,
    A_READ_UNIQUE = 2'd1,
    A_UPGRADE     = 2'd2
  } l2a_op_e;

  typedef enum logic [0:0] {
    B_PROBE_INVALIDATE = 1'b0,
    B_PROBE_SHARED     = 1'b1
  } l2b_op_e;

  typedef enum logic [1:0] {
    C_WRITEBACK      = 2'd0,
    C_PROBE_ACK      = 2'd1,
    C_PROBE_ACK_DATA = 2'd2
  } l2c_op_e;

  typedef enum logic [1:0] {
    D_GRANT_DATA = 2'd0,
    D_GRANT      = 2'd1,
    D_WB_ACK     = 2'd2
  } l2d_op_e;

  typedef enum logic [0:0] {
    GRANT_SHARED    = 1'b0,
    GRANT_EXCLUSIVE = 1'b1
  } grant_param_e;

  // COHERENCE STATE
  typedef enum logic [1:0] {
    MESI_I = 2'd0,
    MESI_S = 2'd1,
    MESI_E = 2'd2,
    MESI_M = 2'd3
  } mesi_e;

  // LOAD PIPE OUTCOME AT E2
  typedef enum logic [1:0] {
    LD_DONE   = 2'd0,  // data delivered at E4
    LD_FAULT  = 2'd1,  // completes with an exception at E4
    LD_SLEEP  = 2'd2,  // waits in the LQ for wait_reason
    LD_REPLAY = 2'd3   // eligible for replay at once
  } ld_outcome_e;

  // LOAD SLEEP REASONS
  typedef enum logic [2:0] {
    WAIT_NONE     = 3'd0,
    WAIT_STD      = 3'd1,  // covering store has no data yet
    WAIT_SQ_DRAIN = 3'd2,  // partial overlap, store must leave the SQ
    WAIT_TLB      = 3'd3,  // DTLB miss, refill pending
    WAIT_MISS     = 3'd4,  // L1 miss, MSHR request not yet answered
    WAIT_MSHR     = 3'd5,  // L1 miss, sleeping on an MSHR
    WAIT_MSHR_ANY = 3'd6,  // every MSHR busy
    WAIT_BARRIER  = 3'd7   // older FENCE, AMO, LR or SC pending
  } ld_wait_e;

  // STA RESULT AT S2
  typedef enum logic [1:0] {
    STA_OK       = 2'd0,
    STA_FAULT    = 2'd1,
    STA_TLB_MISS = 2'd2
  } sta_status_e;

  // L1 CONTROLLER OPERATIONS
  typedef enum logic [2:0] {
    OP_FILL   = 3'd0,
    OP_WBREAD = 3'd1,
    OP_MISS   = 3'd2,
    OP_CSB    = 3'd3,
    OP_PROBE  = 3'd4,
    OP_ATOM   = 3'd5
  } ctrl_op_e;

  // CONTROLLER RESPONSES TO MISS AND STORE-BUFFER REQUESTS
  typedef enum logic [1:0] {
    MISS_PRESENT = 2'd0,  // line is in the L1 now, replay
    MISS_MSHR    = 2'd1,  // sleep on the MSHR named in the response
    MISS_FULL    = 2'd2   // no MSHR may be taken, sleep until one frees
  } miss_status_e;

  typedef enum logic [1:0] {
    CSB_WR_DONE  = 2'd0,  // bytes written, entry may be freed
    CSB_WR_MSHR  = 2'd1,  // ownership requested, retry when the MSHR frees
    CSB_WR_RETRY = 2'd2   // structural hazard, retry at once
  } csb_wr_status_e;

  // L1 RESPONSES TO SEQUENCER REQUESTS
  typedef enum logic [1:0] {
    ATOM_DONE  = 2'd0,  // performed, data and SC outcome valid
    ATOM_MSHR  = 2'd1,  // ownership requested, retry when the MSHR's busy bit falls
    ATOM_RETRY = 2'd2   // structural hazard, retry at once
  } atom_status_e;

  localparam int LR_WINDOW_CYCLES = 64;  // reserved line kept against probes after an LR

  // HELPERS
  // PC[0] is always zero and PC[1] is set only by compressed instructions.
  function automatic logic [SSIT_IDX_W-1:0] ssit_index(input logic [VA_W-1:0] pc);
    return pc[SSIT_IDX_W:1] ^ pc[2*SSIT_IDX_W:SSIT_IDX_W+1];
  endfunction

  function automatic logic is_seq_kind(input uop_kind_e kind);
    return kind inside {UOP_LR, UOP_SC, UOP_AMO, UOP_FENCE};
  endfunction

  function automatic logic [DWORD_BYTES-1:0] byte_mask(input logic [DWORD_OFFSET_W-1:0] offset,
                                                       input mem_size_e size);
    logic [DWORD_BYTES-1:0] base;
    unique case (size)
      SIZE_B:  base = 8'b0000_0001;
      SIZE_H:  base = 8'b0000_0011;
      SIZE_W:  base = 8'b0000_1111;
      default: base = 8'b1111_1111;
    endcase
    return base << offset;
  endfunction

  function automatic logic misaligned(input logic [DWORD_OFFSET_W-1:0] offset,
                                      input mem_size_e size);
    unique case (size)
      SIZE_B:  return 1'b0;
      SIZE_H:  return offset[0];
      SIZE_W:  return |offset[1:0];
      default: return |offset;
    endcase
  endfunction

endpackage
