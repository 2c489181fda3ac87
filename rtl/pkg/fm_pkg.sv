// Types and constants shared by every Fumitory-MCC unit
package fm_pkg;

  // Architecture limits
  //
  // Types are sized for the large build. The small build uses the same types
  // and leaves the upper indices unused.
  localparam int XLEN = 32;
  localparam int MAX_CLUSTERS = 4;
  localparam int MAX_CORES = 4;
  localparam int MAX_LANES = 4;
  localparam int MAX_HARTS = MAX_CLUSTERS * MAX_CORES;
  localparam int NUM_VREGS = 32;
  localparam int LANE_VREG_BITS = 64;
  localparam int LANE_VREG_WORDS = LANE_VREG_BITS / 32;
  localparam int MAX_VLEN = MAX_LANES * LANE_VREG_BITS;
  localparam int MAX_VL = MAX_VLEN * 8 / 8;
  localparam int VL_W = $clog2(MAX_VL + 1);
  localparam int VSTART_W = $clog2(MAX_VL);
  localparam int LINE_BYTES = 32;
  localparam int FLIT_W = 128;
  localparam int BEAT_BYTES = FLIT_W / 8;
  localparam int MAX_BURST_BEATS = 16;
  localparam int NUM_BARRIERS = 8;
  localparam int DMA_QUEUE_DEPTH = 8;

  // Build configurations
  localparam int LARGE_CLUSTERS = 4;
  localparam int LARGE_CORES = 4;
  localparam int LARGE_LANES = 4;
  localparam int LARGE_BANKS = 32;
  localparam int LARGE_BANK_WORDS = 1024;
  localparam int LARGE_L2_BYTES = 512 * 1024;
  localparam int LARGE_MESH_X = 2;
  localparam int LARGE_MESH_Y = 2;

  localparam int SMALL_CLUSTERS = 2;
  localparam int SMALL_CORES = 2;
  localparam int SMALL_LANES = 2;
  localparam int SMALL_BANKS = 16;
  localparam int SMALL_BANK_WORDS = 512;
  localparam int SMALL_L2_BYTES = 128 * 1024;
  localparam int SMALL_MESH_X = 2;
  localparam int SMALL_MESH_Y = 1;

  // Address map
  localparam logic [31:0] TCDM_BASE = 32'h1000_0000;
  localparam logic [31:0] TCDM_CLUSTER_STRIDE = 32'h0100_0000;
  localparam logic [31:0] L2_BASE = 32'h1C00_0000;
  localparam logic [31:0] PERIPH_BASE = 32'h1F00_0000;
  localparam logic [31:0] PERIPH_SIZE = 32'h0001_0000;
  localparam logic [31:0] DRAM_BASE = 32'h8000_0000;

  localparam logic [15:0] PERIPH_EBP_OFFSET = 16'h0000;
  localparam logic [15:0] PERIPH_DMA_OFFSET = 16'h1000;
  localparam logic [15:0] PERIPH_ICACHE_OFFSET = 16'h2000;

  typedef enum logic [2:0] {
    REGION_NONE,
    REGION_TCDM,
    REGION_L2,
    REGION_PERIPH,
    REGION_DRAM
  } region_e;

  // Event status bits of the event and barrier unit
  localparam int EVT_BARRIER_LSB = 0;
  localparam int EVT_DMA = 8;
  localparam int EVT_DOORBELL = 9;
  localparam int EVT_SOFTWARE = 10;
  localparam int EVT_BUS_ERROR = 11;
  localparam int EVT_W = 12;

  // Atomic operations carried by memory requests
  typedef enum logic [3:0] {
    AMO_NONE = 4'd0,
    AMO_LR   = 4'd1,
    AMO_SC   = 4'd2,
    AMO_SWAP = 4'd3,
    AMO_ADD  = 4'd4,
    AMO_XOR  = 4'd5,
    AMO_AND  = 4'd6,
    AMO_OR   = 4'd7,
    AMO_MIN  = 4'd8,
    AMO_MAX  = 4'd9,
    AMO_MINU = 4'd10,
    AMO_MAXU = 4'd11
  } amo_e;

  // Word request to the shared memory
  //
  // A request is transferred when valid and ready are both high. The response
  // comes exactly two cycles later, with no backpressure, and every request
  // gets one, writes included.
  typedef struct packed {
    logic [31:0] addr;
    logic        we;
    logic [3:0]  be;
    logic [31:0] wdata;
    amo_e        amo;
    logic [1:0]  hart;
  } tcdm_req_t;

  typedef struct packed {
    logic [31:0] rdata;
    logic        err;
  } tcdm_rsp_t;

  // Core data port
  //
  // Responses return in request order. A posted store (to L2, DRAM or a remote
  // cluster) is answered at once on this port and completes later on the
  // posted-store acknowledge lines. A wait load to the event unit may come back
  // cancelled, in which case the core traps or halts at that load.
  typedef struct packed {
    logic [31:0] addr;
    logic        we;
    logic [3:0]  be;
    logic [31:0] wdata;
    amo_e        amo;
  } dmem_req_t;

  typedef struct packed {
    logic [31:0] rdata;
    logic        err;
    logic        cancelled;
  } dmem_rsp_t;

  // Vector configuration
  typedef struct packed {
    logic       vill;
    logic       vma;
    logic       vta;
    logic [2:0] vsew;
    logic [2:0] vlmul;
  } vtype_t;

  typedef enum logic [1:0] {
    SEW_8  = 2'd0,
    SEW_16 = 2'd1,
    SEW_32 = 2'd2
  } sew_e;

  // Vector issue queue entry, core to sequencer
  typedef struct packed {
    logic [31:0]       insn;
    logic [31:0]       rs1;
    logic [31:0]       rs2;
    logic [VL_W-1:0]   vl;
    vtype_t            vtype;
    logic [VSTART_W-1:0] vstart;
    logic              serial;
    logic              scalar_result;
  } vinsn_t;

  // Completion of a serialized or scalar-returning vector instruction
  typedef struct packed {
    logic                fault;
    logic [3:0]          cause;
    logic [VSTART_W-1:0] index;
    logic [31:0]         tval;
    logic [31:0]         result;
  } vdone_t;

  // Custom-0 vector functions (funct6)
  localparam logic [6:0] OPC_CUSTOM0 = 7'b000_1011;
  localparam logic [6:0] OPC_OPV = 7'b101_0111;
  localparam logic [6:0] OPC_LOADFP = 7'b000_0111;
  localparam logic [6:0] OPC_STOREFP = 7'b010_0111;

  localparam logic [5:0] C0_VDOT4 = 6'b000000;
  localparam logic [5:0] C0_VDOT4U = 6'b000001;
  localparam logic [5:0] C0_VREQUANT = 6'b000010;
  localparam logic [5:0] C0_VEXP = 6'b010000;
  localparam logic [5:0] C0_VRECMUL = 6'b010001;
  localparam logic [5:0] C0_VRSQRT = 6'b010010;
  localparam logic [5:0] C0_VRSQRTMUL = 6'b010011;
  localparam logic [5:0] C0_VGELU = 6'b010100;

  // Floating-point custom-0 codes, all at SEW 32
  localparam logic [5:0] C0_VFADD = 6'b100000;
  localparam logic [5:0] C0_VFSUB = 6'b100001;
  localparam logic [5:0] C0_VFMUL = 6'b100010;
  localparam logic [5:0] C0_VFMIN = 6'b100011;
  localparam logic [5:0] C0_VFMAX = 6'b100100;
  localparam logic [5:0] C0_VFMACC = 6'b100101;
  localparam logic [5:0] C0_VFDOT2 = 6'b100110;
  localparam logic [5:0] C0_VFDOT4_E4M3 = 6'b100111;
  localparam logic [5:0] C0_VFDOT4_E5M2 = 6'b101000;
  localparam logic [5:0] C0_VFCVT = 6'b101001;
  localparam logic [5:0] C0_VFREDSUM = 6'b101100;
  localparam logic [5:0] C0_VFREDMAX = 6'b101101;
  localparam logic [5:0] C0_VFREDMIN = 6'b101110;
  localparam logic [5:0] C0_VFEXP = 6'b110000;
  localparam logic [5:0] C0_VFRECMUL = 6'b110001;
  localparam logic [5:0] C0_VFRSQRT = 6'b110010;
  localparam logic [5:0] C0_VFRSQRTMUL = 6'b110011;
  localparam logic [5:0] C0_VFGELU = 6'b110100;

  // Conversion of vfcvt.v, chosen by its vs1 field
  localparam logic [4:0] CVT_F32_TO_BF16 = 5'd0;
  localparam logic [4:0] CVT_BF16_TO_F32 = 5'd1;
  localparam logic [4:0] CVT_F32_TO_E4M3 = 5'd2;
  localparam logic [4:0] CVT_E4M3_TO_F32 = 5'd3;
  localparam logic [4:0] CVT_F32_TO_E5M2 = 5'd4;
  localparam logic [4:0] CVT_E5M2_TO_F32 = 5'd5;
  localparam logic [4:0] CVT_F32_TO_I32 = 5'd6;
  localparam logic [4:0] CVT_I32_TO_F32 = 5'd7;

  // Non-linear unit element interface, one per lane
  localparam int NLU_LATENCY = 8;

  // The floating-point operations are {funct6[5], funct6[2:0]}
  typedef enum logic [3:0] {
    NLU_EXP       = 4'd0,
    NLU_RECMUL    = 4'd1,
    NLU_RSQRT     = 4'd2,
    NLU_RSQRTMUL  = 4'd3,
    NLU_GELU      = 4'd4,
    NLU_FEXP      = 4'd8,
    NLU_FRECMUL   = 4'd9,
    NLU_FRSQRT    = 4'd10,
    NLU_FRSQRTMUL = 4'd11,
    NLU_FGELU     = 4'd12
  } nlu_op_e;

  // Network interface requesters
  //
  // Single-word requesters carry a tag that comes back with the response.
  typedef struct packed {
    logic [31:0] addr;
    logic        we;
    logic [3:0]  be;
    logic [31:0] wdata;
    amo_e        amo;
    logic [7:0]  tag;
  } ni_word_req_t;

  typedef struct packed {
    logic [31:0] rdata;
    logic        err;
    logic [7:0]  tag;
  } ni_word_rsp_t;

  // Burst requests of the DMA and the instruction cache
  typedef struct packed {
    logic [31:0] addr;
    logic        we;
    logic [3:0]  beats_m1;
    logic [3:0]  first_mask;
    logic [3:0]  last_mask;
    logic [4:0]  tag;
  } ni_burst_req_t;

  // Read data beats, and one response with last set for each write burst
  typedef struct packed {
    logic [FLIT_W-1:0] data;
    logic              we;
    logic              last;
    logic              err;
    logic [4:0]        tag;
  } ni_burst_rsp_t;

  // Cluster peripheral bus
  //
  // Responses return in request order with variable latency. A wait load to
  // the event unit is held until its wake condition or its cancellation.
  typedef struct packed {
    logic [15:0] addr;
    logic        we;
    logic [3:0]  be;
    logic [31:0] wdata;
    logic [1:0]  core;
  } periph_req_t;

  // Mesh
  localparam int NUM_PORTS = 5;
  typedef enum logic [2:0] {
    PORT_NORTH = 3'd0,
    PORT_EAST  = 3'd1,
    PORT_SOUTH = 3'd2,
    PORT_WEST  = 3'd3,
    PORT_LOCAL = 3'd4
  } port_e;

  localparam int NUM_VNETS = 2;
  localparam int VCS_PER_VNET = 2;
  localparam int NUM_VCS = NUM_VNETS * VCS_PER_VNET;

  typedef enum logic {
    VNET_REQ = 1'b0,
    VNET_RSP = 1'b1
  } vnet_e;

  // VC 0 of each network carries multi-flit packets, VC 1 single flits
  typedef enum logic {
    VC_BULK = 1'b0,
    VC_WORD = 1'b1
  } vc_class_e;

  typedef enum logic [2:0] {
    MSG_READ      = 3'd0,
    MSG_WRITE     = 3'd1,
    MSG_AMO       = 3'd2,
    MSG_READ_RSP  = 3'd3,
    MSG_WRITE_RSP = 3'd4,
    MSG_ERROR_RSP = 3'd5
  } msg_e;

  // Endpoint at a mesh position: the cluster, or the memory tile at (0,0)
  typedef enum logic {
    EP_CLUSTER = 1'b0,
    EP_MEMTILE = 1'b1
  } endpoint_e;

  typedef enum logic [2:0] {
    REQR_ICACHE = 3'd0,
    REQR_DMA    = 3'd1,
    REQR_CORE   = 3'd2,
    REQR_VLSU   = 3'd3,
    REQR_DEBUG  = 3'd4
  } requester_e;

  typedef struct packed {
    logic [1:0] x;
    logic [1:0] y;
    endpoint_e  ep;
  } node_t;

  // Head flit
  //
  // Bits 127:107 are reserved and zero. A single-word packet carries its data
  // in the head flit and has no data flits. A burst has one data flit per beat.
  typedef struct packed {
    logic [20:0] reserved;
    node_t       dst;
    node_t       src;
    requester_e  requester;
    logic [1:0]  unit;
    logic        epoch;
    logic [7:0]  tag;
    msg_e        msg;
    amo_e        amo;
    logic [3:0]  beats_m1;
    logic [3:0]  first_mask;
    logic [3:0]  last_mask;
    logic [31:0] addr;
    logic [31:0] data;
  } head_flit_t;

  // Link between routers: one flit and four credit returns per cycle
  //
  // A poisoned data flit writes nothing, and in a read response it marks a
  // beat that failed.
  typedef struct packed {
    logic              valid;
    vnet_e             vnet;
    vc_class_e         vc;
    logic              head;
    logic              tail;
    logic              poison;
    logic [FLIT_W-1:0] data;
  } flit_t;

  typedef logic [NUM_VCS-1:0] credit_t;

  function automatic int vc_index(vnet_e vnet, vc_class_e vc);
    return 2 * int'(vnet) + int'(vc);
  endfunction

  // Address decode
  function automatic region_e region_of(logic [31:0] addr, logic [2:0] clusters,
                                        logic [23:0] tcdm_bytes, logic [23:0] l2_bytes);
    region_e region;
    region = REGION_NONE;
    if (addr[31]) begin
      region = REGION_DRAM;
    end else if (addr[31:28] == TCDM_BASE[31:28] && {1'b0, addr[27:24]} < {2'b0, clusters}) begin
      if (addr[23:0] < tcdm_bytes) region = REGION_TCDM;
    end else if (addr[31:24] == L2_BASE[31:24]) begin
      if (addr[23:0] < l2_bytes) region = REGION_L2;
    end else if (addr[31:16] == PERIPH_BASE[31:16]) begin
      region = REGION_PERIPH;
    end
    return region;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [1:0] tcdm_cluster_of(logic [31:0] addr);
    return addr[25:24];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Commit and scalar store trace of a core
  typedef struct packed {
    logic        valid;
    logic        trap;
    logic        irq;
    logic [31:0] cause;
    logic [31:0] pc;
    logic [31:0] insn;
    logic        rd_we;
    logic [4:0]  rd;
    logic [31:0] rd_value;
  } commit_trace_t;

  typedef struct packed {
    logic        valid;
    logic [31:0] addr;
    logic [3:0]  be;
    logic [31:0] data;
  } store_trace_t;

  // Leading-one position of a nonzero word
  // Bit 0 never decides the position, so the lowest bit of each step is unused
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [4:0] leading_one(logic [31:0] value);
    logic [15:0] half;
    logic [ 7:0] quarter;
    logic [ 3:0] nibble;
    leading_one[4] = (value[31:16] != '0);
    half = leading_one[4] ? value[31:16] : value[15:0];
    leading_one[3] = (half[15:8] != '0);
    quarter = leading_one[3] ? half[15:8] : half[7:0];
    leading_one[2] = (quarter[7:4] != '0);
    nibble = leading_one[2] ? quarter[7:4] : quarter[3:0];
    leading_one[1] = (nibble[3:2] != '0);
    leading_one[0] = leading_one[1] ? nibble[3] : nibble[1];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
