// Micro-op and scoreboard types of the vector unit
package fm_vector_pkg;
  import fm_pkg::*;

  // Register file slice of one lane, addressed in 32-bit words
  localparam int VRF_WORDS = NUM_VREGS * LANE_VREG_WORDS;
  localparam int VADDR_W = $clog2(VRF_WORDS);
  localparam int VFRONT_W = VADDR_W + 1;

  // Two banks by word parity, the row is the register number
  localparam int VRF_BANKS = 2;
  localparam int VROW_W = VADDR_W - 1;
  localparam int VRF_READ_PORTS = 4;
  localparam int READ_A = 0;
  localparam int READ_B = 1;
  localparam int READ_C = 2;
  localparam int READ_STORE = 3;

  // Element groups of one register group (LMUL 8, two per register)
  localparam int MAX_GROUPS = 8 * LANE_VREG_WORDS;
  localparam int GROUP_W = $clog2(MAX_GROUPS + 1);

  localparam int SB_ENTRIES = 12;
  localparam int SB_ID_W = $clog2(SB_ENTRIES);

  // Cycles from group issue to the register-file write of that group. The
  // three delays are all odd so that two streaming pipes in opposite banks
  // also write W1 in opposite banks. The ALU has a spare stage for that.
  localparam int ALU_WRITE_DELAY = 3;
  localparam int MUL_STAGES = 7;
  localparam int MUL_WRITE_DELAY = MUL_STAGES;
  localparam int NLU_WRITE_DELAY = NLU_LATENCY + 1;

  // Cycles from i_valid to o_valid of the pipelined FP32 adder fm_vfadd
  localparam int FADD_LATENCY = 4;

  // Cycles from the last group of a reduction to its launch into the tree
  localparam int REDUCE_LAUNCH_DELAY = 2;

  // Cycles from the last group of a reduction to the write of its result,
  // or one more when that cycle is already booked
  function automatic int tree_write_delay(int lanes);
    return REDUCE_LAUNCH_DELAY + $clog2(4 * lanes) + 2;
  endfunction

  // vfredsum.vs launches once the lane adders have returned its last group.
  // Its tree has one adder per level, the first level walks its 2 * lanes
  // pairs one per cycle, and one more adder adds vs1[0].
  localparam int FSUM_LAUNCH_DELAY = REDUCE_LAUNCH_DELAY + FADD_LATENCY;

  function automatic int fsum_tree_latency(int lanes);
    return 2 * lanes + FADD_LATENCY * ($clog2(4 * lanes) + 1);
  endfunction

  function automatic int fsum_write_delay(int lanes);
    return FSUM_LAUNCH_DELAY + fsum_tree_latency(lanes);
  endfunction

  // vfredsum.vs past their last group and not yet written, at most
  localparam int FSUM_IN_FLIGHT = 2;

  // Result trees, each with its own W1 slots
  localparam int TREE_INT = 0;
  localparam int TREE_FSUM = 1;
  localparam int TREES = 2;

  // Trap causes reported on o_vdone
  localparam logic [3:0] CAUSE_LOAD_MISALIGNED = 4'd4;
  localparam logic [3:0] CAUSE_LOAD_FAULT = 4'd5;
  localparam logic [3:0] CAUSE_STORE_MISALIGNED = 4'd6;
  localparam logic [3:0] CAUSE_STORE_FAULT = 4'd7;

  typedef enum logic [1:0] {
    PIPE_ALU,
    PIPE_MUL,
    PIPE_NLU,
    PIPE_LSU
  } pipe_e;

  typedef enum logic [5:0] {
    ALU_ADD,
    ALU_SUB,
    ALU_RSUB,
    ALU_AND,
    ALU_OR,
    ALU_XOR,
    ALU_SLL,
    ALU_SRL,
    ALU_SRA,
    ALU_MINU,
    ALU_MIN,
    ALU_MAXU,
    ALU_MAX,
    ALU_MERGE,
    ALU_MOVE,
    ALU_MSEQ,
    ALU_MSNE,
    ALU_MSLTU,
    ALU_MSLT,
    ALU_MSLEU,
    ALU_MSLE,
    ALU_MSGTU,
    ALU_MSGT,
    ALU_MAND,
    ALU_MNAND,
    ALU_MANDN,
    ALU_MXOR,
    ALU_MOR,
    ALU_MNOR,
    ALU_MORN,
    ALU_MXNOR,
    ALU_REDSUM,
    ALU_REDMAXU,
    ALU_REDMAX,
    ALU_REDMINU,
    ALU_REDMIN,
    ALU_REDAND,
    ALU_REDOR,
    ALU_REDXOR,
    ALU_WREDSUMU,
    ALU_WREDSUM,
    ALU_CPOP,
    ALU_FIRST,
    ALU_MVXS,
    ALU_FREDSUM,
    ALU_FREDMAX,
    ALU_FREDMIN
  } alu_op_e;

  typedef enum logic [2:0] {
    MUL_MUL,
    MUL_MULH,
    MUL_MULHU,
    MUL_MACC,
    MUL_DOT,
    MUL_DOTU,
    MUL_REQUANT
  } mul_op_e;

  // Floating-point operations of the multiply pipe. A multiply-pipe micro-op
  // carries {1'b1, fpu_op_e} for these and a mul_op_e for the integer ones.
  typedef enum logic [4:0] {
    FPU_ADD,
    FPU_SUB,
    FPU_MUL,
    FPU_MIN,
    FPU_MAX,
    FPU_MACC,
    FPU_DOT2,
    FPU_DOT4_E4M3,
    FPU_DOT4_E5M2,
    FPU_F32_TO_BF16,
    FPU_BF16_TO_F32,
    FPU_F32_TO_E4M3,
    FPU_E4M3_TO_F32,
    FPU_F32_TO_E5M2,
    FPU_E5M2_TO_F32,
    FPU_F32_TO_I32,
    FPU_I32_TO_F32
  } fpu_op_e;

  typedef enum logic [2:0] {
    MEM_UNIT,
    MEM_STRIDED,
    MEM_INDEXED,
    MEM_ORDERED,
    MEM_MASK
  } mem_kind_e;

  // How a pipe walks the destination
  typedef enum logic [2:0] {
    DEST_GROUPS,
    DEST_MASK,
    DEST_REDUCE,
    DEST_SCALAR,
    DEST_NONE
  } dest_kind_e;

  // Element width code: 0 for mask bits, otherwise a sew_e plus one
  typedef enum logic [1:0] {
    EW_BIT = 2'd0,
    EW_8   = 2'd1,
    EW_16  = 2'd2,
    EW_32  = 2'd3
  } ew_e;

  typedef struct packed {
    pipe_e               pipe;
    logic [5:0]          op;
    ew_e                 ew;
    sew_e                index_sew;
    mem_kind_e           mem_kind;
    logic                store;
    logic                masked;
    logic                vs1_vector;
    logic                vs2_used;
    logic                vd_read;
    dest_kind_e          dest_kind;
    logic [4:0]          vd;
    logic [4:0]          vs1;
    logic [4:0]          vs2;
    logic [3:0]          data_regs;
    logic [3:0]          index_regs;
    logic [31:0]         scalar;
    logic [31:0]         stride;
    logic [VL_W-1:0]     vl;
    logic [VSTART_W-1:0] vstart;
    logic [GROUP_W-1:0]  group_first;
    logic [GROUP_W-1:0]  group_end;
    logic                serial;
    logic                scalar_result;
    logic [SB_ID_W-1:0]  id;
  } uop_t;

  // Word ranges [lo, hi) in a lane slice, empty when lo equals hi
  typedef struct packed {
    logic [VFRONT_W-1:0] lo;
    logic [VFRONT_W-1:0] hi;
  } vrange_t;

  // Scoreboard query of one pipe for the group it is about to issue, with the
  // banks its group writes through W1 and whether it ends a reduction, and
  // which one
  typedef struct packed {
    logic                 valid;
    logic [SB_ID_W-1:0]   id;
    vrange_t [2:0]        reads;
    vrange_t              write;
    logic [VRF_BANKS-1:0] write_banks;
    logic                 reduce_last;
    logic                 reduce_fsum;
  } sb_query_t;

  // Frontier moves reported by a pipe
  typedef struct packed {
    logic                valid;
    logic [SB_ID_W-1:0]  id;
    logic [VFRONT_W-1:0] front_a;
    logic [VFRONT_W-1:0] front_b;
  } sb_read_update_t;

  typedef struct packed {
    logic                valid;
    logic [SB_ID_W-1:0]  id;
    logic [VFRONT_W-1:0] front;
  } sb_write_update_t;

  typedef struct packed {
    logic               valid;
    logic [SB_ID_W-1:0] id;
  } sb_event_t;

  // Completion with a scalar result or a fault
  typedef struct packed {
    logic               valid;
    logic [SB_ID_W-1:0] id;
    vdone_t             done;
  } vdone_event_t;

  function automatic vrange_t word_range(logic [4:0] vreg, logic [GROUP_W-1:0] first,
                                         logic [GROUP_W-1:0] count);
    vrange_t range;
    range.lo = VFRONT_W'({vreg, 1'b0}) + VFRONT_W'(first);
    range.hi = range.lo + VFRONT_W'(count);
    return range;
  endfunction

  localparam vrange_t EMPTY_RANGE = '0;

  // Lane control of a pipe in its issue cycle, shared by all lanes
  typedef struct packed {
    logic               valid;
    logic [5:0]         op;
    ew_e                ew;
    logic [VADDR_W-1:0] raddr_a;
    logic [VADDR_W-1:0] raddr_b;
    logic [VADDR_W-1:0] raddr_c;
    logic               vs1_vector;
    logic [31:0]        scalar;
    logic               first;
    logic               step;
    // Element group mod 4, the accumulator of a vfredsum.vs group
    logic [1:0]         group_low;
  } pipe_issue_t;

  // One issued group on its way to the register-file write
  typedef struct packed {
    logic                       valid;
    logic                       marker;
    logic                       first;
    logic                       last;
    logic                       group_done;
    logic [SB_ID_W-1:0]         id;
    dest_kind_e                 dest_kind;
    logic [5:0]                 op;
    ew_e                        ew;
    logic [4:0]                 vd;
    logic [GROUP_W-1:0]         group;
    logic [VADDR_W-1:0]         waddr;
    logic [MAX_LANES-1:0][31:0] bits;
  } pipe_stage_t;

  // Register-file write of one lane, with a bit enable
  typedef struct packed {
    logic [31:0]        bits;
    logic [VADDR_W-1:0] addr;
    logic [31:0]        data;
  } vrf_write_t;

  // Compare bits of one group, packed into their mask word, on the way to W1
  localparam int MASK_WORDS = 4;

  typedef struct packed {
    logic [$clog2(MAX_LANES)-1:0] lane;
    logic [VADDR_W-1:0]           addr;
    logic [31:0]                  data;
    logic [31:0]                  bits;
    logic                         last;
    logic [SB_ID_W-1:0]           id;
  } mask_word_t;

  // Reduction operator of the accumulators and the tree
  typedef enum logic [3:0] {
    RED_SUM,
    RED_MAXU,
    RED_MAX,
    RED_MINU,
    RED_MIN,
    RED_AND,
    RED_OR,
    RED_XOR,
    RED_FMAX,
    RED_FMIN
  } red_op_e;

  // The canonical NaN is the identity of fmin and fmax, which drop a single
  // NaN operand, and -0 that of the FP32 sum
  localparam logic [31:0] RED_CANONICAL_NAN = 32'h7FC0_0000;
  localparam logic [31:0] FSUM_IDENTITY = 32'h8000_0000;

  function automatic red_op_e red_op_of(alu_op_e op);
    unique case (op)
      ALU_REDMAXU: return RED_MAXU;
      ALU_REDMAX: return RED_MAX;
      ALU_REDMINU: return RED_MINU;
      ALU_REDMIN: return RED_MIN;
      ALU_REDAND: return RED_AND;
      ALU_REDOR: return RED_OR;
      ALU_REDXOR: return RED_XOR;
      ALU_FREDMAX: return RED_FMAX;
      ALU_FREDMIN: return RED_FMIN;
      default: return RED_SUM;
    endcase
  endfunction

  function automatic logic [31:0] red_identity(red_op_e op);
    unique case (op)
      RED_MAX: return 32'h8000_0000;
      RED_MIN: return 32'h7FFF_FFFF;
      RED_MINU, RED_AND: return 32'hFFFF_FFFF;
      RED_FMAX, RED_FMIN: return RED_CANONICAL_NAN;
      default: return 32'h0000_0000;
    endcase
  endfunction

  // FP32 minimum and maximum as RISC-V fmin and fmax, with subnormal
  // operands read as zeros of their sign and -0 below +0
  function automatic logic [31:0] red_fp_flush(logic [31:0] value);
    return (value[30:23] == 8'd0) ? {value[31], 31'd0} : value;
  endfunction

  function automatic logic red_fp_is_nan(logic [30:0] magnitude);
    return (magnitude[30:23] == 8'hFF) && (magnitude[22:0] != '0);
  endfunction

  function automatic logic red_fp_less(logic [31:0] x, logic [31:0] y);
    if (x[31] != y[31]) return x[31];
    return x[31] ? (x[30:0] > y[30:0]) : (x[30:0] < y[30:0]);
  endfunction

  function automatic logic [31:0] red_fp_min_max(logic maximum, logic [31:0] x, logic [31:0] y);
    logic [31:0] a;
    logic [31:0] b;
    a = red_fp_flush(x);
    b = red_fp_flush(y);
    if (red_fp_is_nan(a[30:0]) && red_fp_is_nan(b[30:0])) return RED_CANONICAL_NAN;
    if (red_fp_is_nan(a[30:0])) return b;
    if (red_fp_is_nan(b[30:0])) return a;
    return (red_fp_less(a, b) == maximum) ? b : a;
  endfunction

  // Operands are already extended to 32 bits
  function automatic logic [31:0] red_combine(red_op_e op, logic [31:0] x, logic [31:0] y);
    unique case (op)
      RED_MAXU: return (x > y) ? x : y;
      RED_MAX:  return ($signed(x) > $signed(y)) ? x : y;
      RED_MINU: return (x < y) ? x : y;
      RED_MIN:  return ($signed(x) < $signed(y)) ? x : y;
      RED_AND:  return x & y;
      RED_OR:   return x | y;
      RED_XOR:  return x ^ y;
      RED_FMAX: return red_fp_min_max(1'b1, x, y);
      RED_FMIN: return red_fp_min_max(1'b0, x, y);
      default:  return x + y;
    endcase
  endfunction

  // Extend an element of width ew for a reduction
  function automatic logic [31:0] red_extend(logic [31:0] value, ew_e ew, logic is_signed);
    unique case (ew)
      EW_8: return {{24{is_signed & value[7]}}, value[7:0]};
      EW_16: return {{16{is_signed & value[15]}}, value[15:0]};
      default: return value;
    endcase
  endfunction

  // Replicate the low element of a scalar over a word
  function automatic logic [31:0] replicate(logic [31:0] value, ew_e ew);
    unique case (ew)
      EW_8: return {4{value[7:0]}};
      EW_16: return {2{value[15:0]}};
      default: return value;
    endcase
  endfunction

  function automatic logic [31:0] expand_bytes(logic [3:0] bytes);
    return {{8{bytes[3]}}, {8{bytes[2]}}, {8{bytes[1]}}, {8{bytes[0]}}};
  endfunction

  // Load-store unit batches, response rows, instruction slots and lane
  // queue entries. A two-batch load keeps its slot for ten cycles from its
  // start, so five slots let such loads start every other cycle.
  localparam int LSU_ROWS = 8;
  localparam int LSU_ROW_W = $clog2(LSU_ROWS);
  localparam int LSU_BATCH_W = 9;
  localparam int LSU_INDEX_W = 11;
  localparam int LSU_SLOTS = 5;
  localparam int LSU_SLOT_W = $clog2(LSU_SLOTS);

  typedef struct packed {
    logic [7:0]            element;
    logic [LSU_ROW_W-1:0]  row;
    logic [31:0]           addr;
    logic [3:0]            be;
    logic [31:0]           wdata;
    logic                  remote;
    logic                  store;
    logic                  serial;
    logic [LSU_SLOT_W-1:0] slot;
  } lsu_entry_t;

  // Register group of a batch: the batch itself in word mode, otherwise a
  // batch of LANES elements of 2^size_log bytes is a quarter, half or whole
  // group. Index groups use the index width and no word mode.
  function automatic logic [LSU_BATCH_W-1:0] lsu_batch_group(logic [LSU_BATCH_W-1:0] batch,
                                                             logic word_mode, logic [1:0] size_log);
    return word_mode ? batch : (batch >> (2'd2 - size_log));
  endfunction

  // Memory instruction in the load-store unit, with the fields that the
  // generator and the commit rows derive from its micro-op
  typedef struct packed {
    uop_t                   uop;
    logic [1:0]             size_log;
    logic [8:0]             evl;
    logic                   word_mode;
    logic [1:0]             offset;
    logic [LSU_BATCH_W-1:0] batch_first;
    logic [LSU_BATCH_W-1:0] batch_end;
    logic [LSU_BATCH_W-1:0] group_end;
    logic [LSU_ROW_W:0]     window;
    logic                   flush;
  } lsu_context_t;

endpackage
