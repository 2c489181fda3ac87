// Types private to the scalar core
package fm_core_pkg;

  import fm_pkg::*;

  // Exception causes
  localparam logic [4:0] CAUSE_FETCH_ACCESS = 5'd1;
  localparam logic [4:0] CAUSE_ILLEGAL = 5'd2;
  localparam logic [4:0] CAUSE_BREAKPOINT = 5'd3;
  localparam logic [4:0] CAUSE_LOAD_MISALIGNED = 5'd4;
  localparam logic [4:0] CAUSE_LOAD_ACCESS = 5'd5;
  localparam logic [4:0] CAUSE_STORE_MISALIGNED = 5'd6;
  localparam logic [4:0] CAUSE_STORE_ACCESS = 5'd7;
  localparam logic [4:0] CAUSE_ECALL_U = 5'd8;
  localparam logic [4:0] CAUSE_ECALL_M = 5'd11;
  localparam logic [4:0] IRQ_EXTERNAL = 5'd11;
  localparam logic [4:0] IRQ_POSTED_STORE = 5'd16;

  // Privilege levels
  localparam logic [1:0] PRIV_U = 2'b00;
  localparam logic [1:0] PRIV_M = 2'b11;

  // Debug halt causes in dcsr
  localparam logic [2:0] DCAUSE_EBREAK = 3'd1;
  localparam logic [2:0] DCAUSE_HALTREQ = 3'd3;
  localparam logic [2:0] DCAUSE_STEP = 3'd4;

  // Peripheral wait load, counted as a sleep request
  localparam logic [31:0] EVT_WAIT_ADDR = 32'h1F00_001C;

  typedef enum logic [4:0] {
    OP_NONE,
    OP_ALU,
    OP_BRANCH,
    OP_JAL,
    OP_JALR,
    OP_LOAD,
    OP_STORE,
    OP_AMO,
    OP_MUL,
    OP_DIV,
    OP_CSR,
    OP_MRET,
    OP_WFI,
    OP_FENCE,
    OP_FENCE_I,
    OP_VSET,
    OP_VECTOR
  } op_e;

  typedef enum logic [3:0] {
    ALU_ADD,
    ALU_SUB,
    ALU_SLL,
    ALU_SLT,
    ALU_SLTU,
    ALU_XOR,
    ALU_SRL,
    ALU_SRA,
    ALU_OR,
    ALU_AND
  } alu_op_e;

  // Decoded scalar instruction
  typedef struct packed {
    op_e         op;
    alu_op_e     alu_op;
    logic        a_pc;
    logic        a_zero;
    logic        b_imm;
    logic [31:0] imm;
    logic [4:0]  rd;
    logic        rd_we;
    logic [4:0]  rs1;
    logic [4:0]  rs2;
    logic        rs1_used;
    logic        rs2_used;
    logic [2:0]  funct3;
    amo_e        amo;
    logic        exc;
    logic [4:0]  cause;
  } ctrl_t;

  // Vector memory access shapes
  typedef enum logic [1:0] {
    VMEM_NONE,
    VMEM_UNIT,
    VMEM_STRIDED,
    VMEM_INDEXED
  } vmem_e;

  // Result of the vector legality decoder
  typedef struct packed {
    logic       is_vector;
    logic       vset;
    vmem_e      mem;
    logic       mem_store;
    logic       mem_mask;
    logic [1:0] eew_log;
    logic       needs_vstart0;
    logic       scalar_result;
    logic       writes_vreg;
    logic       rs1_used;
    logic       rs2_used;
  } vinfo_t;

  // Address range of a vector memory access, inclusive
  typedef struct packed {
    logic        all;
    logic        empty;
    logic [31:0] first;
    logic [31:0] last;
  } vrange_t;

  // What a data-port response is for
  typedef enum logic [1:0] {
    RSP_IGNORE,
    RSP_LOAD,
    RSP_BLOCKING
  } rsp_kind_e;

  typedef struct packed {
    rsp_kind_e  kind;
    logic [4:0] rd;
    logic [1:0] size;
    logic       sign;
    logic [1:0] offset;
  } rsp_tag_t;

  // Pipeline registers
  typedef enum logic [1:0] {
    BUBBLE_NONE,
    BUBBLE_IRQ,
    BUBBLE_HALT
  } bubble_e;

  typedef enum logic [1:0] {
    FWD_NONE,
    FWD_MEM,
    FWD_WB
  } fwd_e;

  // Decode to execute
  typedef struct packed {
    bubble_e         bubble;
    logic [2:0]      halt_cause;
    logic [31:0]     pc;
    logic [31:0]     pc_next;
    logic [31:0]     insn;
    ctrl_t           ctrl;
    vinfo_t          vinfo;
    logic [31:0]     tval;
    logic [31:0]     rs1_value;
    logic [31:0]     rs2_value;
    fwd_e            rs1_fwd;
    fwd_e            rs2_fwd;
    logic            predict_taken;
    logic [31:0]     target;
    logic [VL_W-1:0] vl;
    logic [10:0]     length_m1;
    logic            vl_zero;
  } ex_t;

  // Execute to memory
  typedef struct packed {
    bubble_e     bubble;
    logic [2:0]  halt_cause;
    logic [31:0] pc;
    logic [31:0] pc_next;
    logic [31:0] insn;
    ctrl_t       ctrl;
    vinfo_t      vinfo;
    logic [31:0] tval;
    logic [31:0] result;
    logic [31:0] operand;
    vtype_t      vtype;
    vrange_t     range;
    logic        range_ok;
  } mem_t;

  // Memory to write-back
  typedef struct packed {
    bubble_e     bubble;
    logic [2:0]  halt_cause;
    logic [31:0] pc;
    logic [31:0] pc_next;
    logic [31:0] insn;
    ctrl_t       ctrl;
    vinfo_t      vinfo;
    logic [31:0] tval;
    logic [31:0] result;
    logic [31:0] operand;
    vtype_t      vtype;
    vrange_t     range;
    logic        fast;
    logic        blocking;
    logic        deferred;
  } wb_t;

endpackage
