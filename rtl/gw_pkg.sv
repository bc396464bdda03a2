// Shared widths, formats and constants of the Glasswort-SWE witness extractor
package gw_pkg;

  // Bus widths
  localparam int unsigned AddrW = 48;
  localparam int unsigned DataW = 256;
  localparam int unsigned StrbW = DataW / 8;
  localparam int unsigned BeatBytes = DataW / 8;
  localparam int unsigned AxilAddrW = 12;
  localparam int unsigned AxilDataW = 32;
  localparam int unsigned MaxBurstBeats = 16;
  localparam int unsigned MaxWriteOutstanding = 32;
  localparam int unsigned MaxReadBurstBeats = 8;
  localparam int unsigned MaxReadOutstanding = 8;

  typedef logic [AddrW-1:0] addr_t;
  typedef logic [DataW-1:0] data_t;
  typedef logic [StrbW-1:0] strb_t;

  // AXI response codes
  typedef enum logic [1:0] {
    RespOkay   = 2'b00,
    RespExokay = 2'b01,
    RespSlverr = 2'b10,
    RespDecerr = 2'b11
  } axi_resp_e;

  // Hashes a batch can name. A build has SHA-256, Keccak-256 with SHA3-256
  // only when gw_top's KECCAK parameter is set, and RIPEMD-160 only when its
  // RIPEMD parameter is set.
  typedef enum logic [1:0] {
    HashSha256    = 2'd0,
    HashKeccak256 = 2'd1,
    HashSha3_256  = 2'd2,
    HashRipemd160 = 2'd3
  } hash_e;

  // Trace geometry
  localparam int unsigned CellW = 16;
  localparam int unsigned GroupCells = 8;
  localparam int unsigned RowGroups = 49;
  localparam int unsigned RowCells = RowGroups * GroupCells;
  localparam int unsigned RoundRows = 64;
  localparam int unsigned BlockRows = 65;
  localparam int unsigned GroupIdxW = 6;
  localparam int unsigned RoundW = 7;
  localparam int unsigned HeightW = 23;
  localparam int unsigned MinHeight = 64;
  localparam int unsigned MaxHeight = 1 << 22;
  localparam int unsigned SlotW = 16;
  localparam int unsigned CarryW = 3;

  typedef logic [CellW-1:0] cell_t;
  typedef cell_t [GroupCells-1:0] group_t;
  typedef logic [HeightW-1:0] rows_t;
  typedef logic [SlotW-1:0] slot_t;

  // Padding rows held back in row-major order until after the last real row,
  // so the end-of-batch count encoding runs behind them (18 rows of 49 beats).
  localparam int unsigned TailPadRows = 18;

  // Lookup index space
  localparam int unsigned LkpEntries = 824;
  localparam int unsigned LkpIdxW = 10;
  localparam int unsigned LkpLanes = 8;
  localparam int unsigned LkpXorBase = 0;
  localparam int unsigned LkpAndBase = 256;
  localparam int unsigned LkpAndNotBase = 512;
  localparam int unsigned LkpSplitBase = 768;
  localparam int unsigned LkpCarryBase = 816;
  localparam int unsigned CountW = 32;
  localparam int unsigned MultBanks = 8;
  localparam int unsigned MultBankDepth = 128;
  localparam int unsigned MultBankAddrW = 7;
  localparam int unsigned MultTableLines = 103;

  typedef logic [LkpIdxW-1:0] lkp_idx_t;

  // Fields and layouts
  typedef enum logic [1:0] {
    FieldBabyBear  = 2'd0,
    FieldKoalaBear = 2'd1,
    FieldGoldilocks = 2'd2,
    FieldReserved  = 2'd3
  } field_e;

  typedef enum logic {
    LayoutRowMajor = 1'b0,
    LayoutColMajor = 1'b1
  } layout_e;

  typedef enum logic {
    EncCanonical  = 1'b0,
    EncMontgomery = 1'b1
  } encoding_e;

  localparam logic [31:0] BabyBearP = 32'h7800_0001;
  localparam logic [31:0] KoalaBearP = 32'h7f00_0001;
  localparam logic [63:0] GoldilocksP = 64'hffff_ffff_0000_0001;
  // R^2 mod p with R = 2^32
  localparam logic [31:0] BabyBearR2 = 32'h45dd_dde3;
  localparam logic [31:0] KoalaBearR2 = 32'h17f7_efe4;
  // -p^-1 mod 2^32, equal to p - 2 for both 31-bit fields
  localparam logic [31:0] BabyBearPInv = 32'h77ff_ffff;
  localparam logic [31:0] KoalaBearPInv = 32'h7eff_ffff;

  // Descriptors: 32 bytes, eight little-endian 32-bit words
  localparam int unsigned DescBytes = 32;

  typedef enum logic [3:0] {
    DescBatchStart = 4'h1,
    DescMessage    = 4'h2,
    DescContinue   = 4'h3,
    DescBatchEnd   = 4'h4,
    DescChallenge  = 4'h5
  } desc_type_e;

  typedef struct packed {
    logic [15:0] tag;
    logic [15:0] mult_base_hi;
    logic [31:0] mult_base_lo;
    logic [31:0] result_base_lo;
    logic [31:0] trace_base_lo;
    logic [15:0] result_base_hi;
    logic [15:0] trace_base_hi;
    logic [31:0] col_stride;
    logic [8:0]  height_rsvd;
    logic [22:0] height;
    logic [15:0] count;
    logic [4:0]  rsvd0;
    logic        logup;
    logic [1:0]  hash;
    logic        encoding;
    logic [1:0]  field;
    logic        layout;
    logic [3:0]  dtype;
  } desc_start_t;

  typedef struct packed {
    logic [31:0] rsvd7;
    logic [31:0] rsvd6;
    logic [15:0] addr_rsvd;
    logic [15:0] addr_hi;
    logic [31:0] addr_lo;
    logic [30:0] len_rsvd;
    logic        len_hi;
    logic [31:0] len_lo;
    logic [31:0] rsvd1;
    logic [27:0] rsvd0;
    logic [3:0]  dtype;
  } desc_msg_t;

  typedef struct packed {
    logic [15:0] chain_addr_rsvd;
    logic [15:0] chain_addr_hi;
    logic [31:0] chain_addr_lo;
    logic [15:0] addr_rsvd;
    logic [15:0] addr_hi;
    logic [31:0] addr_lo;
    logic [31:0] rsvd3;
    logic [31:0] blocks;
    logic [31:0] rsvd1;
    logic [27:0] rsvd0;
    logic [3:0]  dtype;
  } desc_cont_t;

  typedef struct packed {
    logic [31:0] rsvd7;
    logic [31:0] rsvd6;
    logic [31:0] rsvd5;
    logic [31:0] rsvd4;
    logic [31:0] rsvd3;
    logic [31:0] rsvd2;
    logic [31:0] rsvd1;
    logic [26:0] rsvd0;
    logic        irq;
    logic [3:0]  dtype;
  } desc_end_t;

  // Challenge of a logUp batch: alpha0 to alpha3 in w1 to w4
  typedef struct packed {
    logic [31:0]       rsvd7;
    logic [31:0]       rsvd6;
    logic [31:0]       rsvd5;
    logic [3:0] [31:0] alpha;
    logic [27:0]       rsvd0;
    logic [3:0]        dtype;
  } desc_chal_t;

  localparam logic [32:0] MaxMessageBytes = 33'h1_0000_0000;
  localparam logic [31:0] MaxContinueBlocks = 32'h0400_0000;

  // Completion status codes
  typedef enum logic [7:0] {
    StatusOk        = 8'h00,
    StatusReadErr   = 8'h01,
    StatusWriteErr  = 8'h02,
    StatusMalformed = 8'h03,
    StatusOverflow  = 8'h04,
    StatusAborted   = 8'h05,
    StatusCplWriteErr = 8'h06
  } status_e;

  // Reasons carried with StatusMalformed
  typedef enum logic [7:0] {
    MalNone        = 8'h00,
    MalType        = 8'h01,
    MalReserved    = 8'h02,
    MalAlign       = 8'h03,
    MalLength      = 8'h04,
    MalHeight      = 8'h05,
    MalCount       = 8'h06,
    MalFieldEnc    = 8'h07,
    MalChainRegion = 8'h08,
    MalStride      = 8'h09,
    MalHashCode    = 8'h0a,  // no longer reported, every hash code names a hash
    MalHashBuild   = 8'h0b,
    MalKecCont     = 8'h0c,
    MalLogupBuild  = 8'h0d,
    MalLogupField  = 8'h0e,
    MalLogupLayout = 8'h0f,
    MalChalPlace   = 8'h10,
    MalChalRange   = 8'h11,
    MalChalBase    = 8'h12
  } malformed_e;

  // Completion record: 32 bytes, one beat
  typedef struct packed {
    logic [30:0] rsvd7;
    logic        phase;
    logic [15:0] err_addr_rsvd;
    logic [15:0] err_addr_hi;
    logic [31:0] err_addr_lo;
    logic [5:0]  rsvd4;
    logic [1:0]  err_resp;
    logic [7:0]  err_reason;
    logic [15:0] err_offset;
    logic [31:0] entries;
    logic [8:0]  rsvd2;
    logic [22:0] real_rows;
    logic [15:0] rsvd1;
    logic [15:0] start_index;
    logic [15:0] tag;
    logic [4:0]  rsvd0;
    logic [2:0]  instance_id;
    logic [7:0]  status;
  } cpl_rec_t;

  // Register map, byte offsets
  localparam logic [AxilAddrW-1:0] RegId        = 12'h000;
  localparam logic [AxilAddrW-1:0] RegCtrl      = 12'h004;
  localparam logic [AxilAddrW-1:0] RegStatus    = 12'h008;
  localparam logic [AxilAddrW-1:0] RegDringBaseLo = 12'h010;
  localparam logic [AxilAddrW-1:0] RegDringBaseHi = 12'h014;
  localparam logic [AxilAddrW-1:0] RegDringSize = 12'h018;
  localparam logic [AxilAddrW-1:0] RegDringHead = 12'h01c;
  localparam logic [AxilAddrW-1:0] RegDringTail = 12'h020;
  localparam logic [AxilAddrW-1:0] RegCringBaseLo = 12'h030;
  localparam logic [AxilAddrW-1:0] RegCringBaseHi = 12'h034;
  localparam logic [AxilAddrW-1:0] RegCringSize = 12'h038;
  localparam logic [AxilAddrW-1:0] RegCringHead = 12'h03c;
  localparam logic [AxilAddrW-1:0] RegCringTail = 12'h040;
  localparam logic [AxilAddrW-1:0] RegIrqStatus = 12'h050;
  localparam logic [AxilAddrW-1:0] RegIrqEnable = 12'h054;
  localparam logic [AxilAddrW-1:0] RegErrLog    = 12'h060;
  localparam logic [AxilAddrW-1:0] RegErrAddrLo = 12'h064;
  localparam logic [AxilAddrW-1:0] RegErrAddrHi = 12'h068;
  localparam logic [AxilAddrW-1:0] RegCntBatches = 12'h070;
  localparam logic [AxilAddrW-1:0] RegCntErrors = 12'h074;
  localparam logic [AxilAddrW-1:0] RegCntBlocks = 12'h078;
  localparam logic [AxilAddrW-1:0] RegCntBeats  = 12'h07c;

  localparam logic [15:0] IdMagic = 16'h6757;
  localparam logic [7:0] IdVersion = 8'h12;

  // ID bits that name the hashes and paths of the build
  localparam int unsigned IdHashSha256 = 3;
  localparam int unsigned IdHashKeccak = 4;
  localparam int unsigned IdHashRipemd = 5;
  localparam int unsigned IdLogup = 6;

  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlAbort = 1;
  localparam int unsigned CtrlRestart = 2;
  localparam int unsigned StatusBusy = 0;
  localparam int unsigned StatusHalted = 1;
  localparam int unsigned StatusClearing = 2;
  localparam int unsigned IrqDone = 0;
  localparam int unsigned IrqError = 1;
  localparam int unsigned IrqHalt = 2;

  localparam int unsigned RingLog2Max = 16;
  localparam int unsigned RingPtrW = RingLog2Max + 1;
  typedef logic [RingPtrW-1:0] ring_ptr_t;

  // Row records from the hash core. A round record uses the word slots by the
  // Rec* names; a finalization record holds H_in in slots 0..7 and H_out in
  // slots 8..15 and uses all 16 carries.
  localparam int unsigned RecWords = 16;
  localparam int unsigned RecCarries = 16;
  localparam int unsigned RecA = 0;
  localparam int unsigned RecB = 1;
  localparam int unsigned RecC = 2;
  localparam int unsigned RecD = 3;
  localparam int unsigned RecE = 4;
  localparam int unsigned RecF = 5;
  localparam int unsigned RecG = 6;
  localparam int unsigned RecH = 7;
  localparam int unsigned RecW = 8;
  localparam int unsigned RecK = 9;
  localparam int unsigned RecNewA = 10;
  localparam int unsigned RecNewE = 11;
  localparam int unsigned RecW2 = 12;
  localparam int unsigned RecW7 = 13;
  localparam int unsigned RecW15 = 14;
  localparam int unsigned RecW16 = 15;
  localparam int unsigned RecHIn = 0;
  localparam int unsigned RecHOut = 8;
  // Carry slots of a round record
  localparam int unsigned RecCeLo = 0;
  localparam int unsigned RecCeHi = 1;
  localparam int unsigned RecCaLo = 2;
  localparam int unsigned RecCaHi = 3;
  localparam int unsigned RecCwLo = 4;
  localparam int unsigned RecCwHi = 5;

  // RIPEMD-160 records also name the step's function (f1 to f5 as 0 to 4)
  // and the split amount of its rotation of S; SHA-256 records leave both 0.
  typedef struct packed {
    logic [2:0]  func;
    logic [1:0]  split;
    logic        final_row;
    logic [5:0]  round;
    logic        first;
    logic        last;
    logic        cont;
    logic        batch_last;
    slot_t       slot;
  } row_ctrl_t;

  typedef struct packed {
    logic [RecCarries-1:0][CarryW-1:0] carry;
    logic [RecWords-1:0][31:0] word;
    row_ctrl_t ctrl;
  } row_rec_t;

  // RIPEMD-160 records. A step record holds one step-line, a tail record the
  // block groups 40 to 47 of a step row (nonzero in row 0 only), and a
  // feed-forward record the whole feed-forward row. Slots 0 to 3 form the
  // record's first group in place; slots 4 to 6 are kept for later groups.
  localparam int unsigned RmdRecS = 0;
  localparam int unsigned RmdRecT = 1;
  localparam int unsigned RmdRecF = 2;
  localparam int unsigned RmdRecX = 3;
  localparam int unsigned RmdRecB = 4;
  localparam int unsigned RmdRecC = 5;
  localparam int unsigned RmdRecD = 6;
  localparam int unsigned RmdRecH0 = 0;
  localparam int unsigned RmdRecH4 = 1;
  localparam int unsigned RmdRecH1 = 4;
  localparam int unsigned RmdRecH2 = 5;
  localparam int unsigned RmdRecH3 = 6;
  localparam int unsigned RmdRecOut0 = 0;
  localparam int unsigned RmdRecOut4 = 4;
  localparam int unsigned RmdRecLeftT = 5;
  localparam int unsigned RmdRecRightT = 6;
  // Carry slots of a step record; a feed-forward record holds c0.lo, c0.hi
  // to c4.lo, c4.hi in slots 0 to 9
  localparam int unsigned RmdRecCsLo = 0;
  localparam int unsigned RmdRecCsHi = 1;
  localparam int unsigned RmdRecCtLo = 2;
  localparam int unsigned RmdRecCtHi = 3;

  // Control group lanes
  localparam int unsigned CtlReal = 0;
  localparam int unsigned CtlRound = 1;
  localparam int unsigned CtlFinal = 2;
  localparam int unsigned CtlSched = 3;
  localparam int unsigned CtlFirst = 4;
  localparam int unsigned CtlLast = 5;
  localparam int unsigned CtlCont = 6;
  localparam int unsigned CtlSlot = 7;

  // Read destinations of gw_rdma
  typedef enum logic {
    RdDestDesc = 1'b0,
    RdDestPad  = 1'b1
  } rd_dest_e;

  // Message jobs from gw_desc to gw_pad
  typedef enum logic {
    JobMessage  = 1'b0,
    JobContinue = 1'b1
  } job_kind_e;

  // Block words from gw_pad
  typedef enum logic {
    BlkMsgWord   = 1'b0,
    BlkChainWord = 1'b1
  } blk_kind_e;

  // SHA-256 initial value and round constants
  localparam logic [7:0][31:0] ShaIv = {
    32'h5be0cd19, 32'h1f83d9ab, 32'h9b05688c, 32'h510e527f,
    32'ha54ff53a, 32'h3c6ef372, 32'hbb67ae85, 32'h6a09e667
  };

  localparam logic [63:0][31:0] ShaK = {
    32'hc67178f2, 32'hbef9a3f7, 32'ha4506ceb, 32'h90befffa,
    32'h8cc70208, 32'h84c87814, 32'h78a5636f, 32'h748f82ee,
    32'h682e6ff3, 32'h5b9cca4f, 32'h4ed8aa4a, 32'h391c0cb3,
    32'h34b0bcb5, 32'h2748774c, 32'h1e376c08, 32'h19a4c116,
    32'h106aa070, 32'hf40e3585, 32'hd6990624, 32'hd192e819,
    32'hc76c51a3, 32'hc24b8b70, 32'ha81a664b, 32'ha2bfe8a1,
    32'h92722c85, 32'h81c2c92e, 32'h766a0abb, 32'h650a7354,
    32'h53380d13, 32'h4d2c6dfc, 32'h2e1b2138, 32'h27b70a85,
    32'h14292967, 32'h06ca6351, 32'hd5a79147, 32'hc6e00bf3,
    32'hbf597fc7, 32'hb00327c8, 32'ha831c66d, 32'h983e5152,
    32'h76f988da, 32'h5cb0a9dc, 32'h4a7484aa, 32'h2de92c6f,
    32'h240ca1cc, 32'h0fc19dc6, 32'hefbe4786, 32'he49b69c1,
    32'hc19bf174, 32'h9bdc06a7, 32'h80deb1fe, 32'h72be5d74,
    32'h550c7dc3, 32'h243185be, 32'h12835b01, 32'hd807aa98,
    32'hab1c5ed5, 32'h923f82a4, 32'h59f111f1, 32'h3956c25b,
    32'he9b5dba5, 32'hb5c0fbcf, 32'h71374491, 32'h428a2f98
  };

  // Keccak-f[1600] rows. A block is two absorb rows and seven rows for each
  // of the 24 rounds. Every row has 42 operation groups, zero groups at
  // 6, 13, 20, 27, 34 and 41 and the control group at 48.
  localparam int unsigned KecRateBytes = 136;
  localparam int unsigned KecRateWords = 34;
  localparam int unsigned KecRateLanes = 17;
  localparam int unsigned KecLanes = 25;
  localparam int unsigned KecRounds = 24;
  localparam int unsigned KecAbsorbRows = 2;
  localparam int unsigned KecRoundRows = 7;
  localparam int unsigned KecBlockRows = KecAbsorbRows + KecRounds * KecRoundRows;
  localparam int unsigned KecRowOps = 42;
  localparam int unsigned KecAbsorbOps = KecAbsorbRows * KecRowOps;
  localparam int unsigned KecRoundOps = KecRoundRows * KecRowOps;
  localparam logic [7:0] KecDomainKeccak = 8'h01;
  localparam logic [7:0] KecDomainSha3 = 8'h06;

  // Group operations from gw_keccak to gw_decomp
  typedef enum logic [2:0] {
    GopZero    = 3'd0,
    GopLimbs   = 3'd1,
    GopXor     = 3'd2,
    GopAndNot  = 3'd3,
    GopSplitLo = 3'd4,
    GopSplitHi = 3'd5,
    GopControl = 3'd6
  } gop_kind_e;

  // Control lanes of a Keccak row
  localparam int unsigned KecCtlReal = 0;
  localparam int unsigned KecCtlRow = 1;
  localparam int unsigned KecCtlRound = 2;
  localparam int unsigned KecCtlAbsorb = 3;
  localparam int unsigned KecCtlFirst = 4;
  localparam int unsigned KecCtlLast = 5;
  localparam int unsigned KecCtlStep = 6;
  localparam int unsigned KecCtlSlot = 7;

  typedef struct packed {
    slot_t      slot;
    logic [7:0] row;
    logic [4:0] round;
    logic [2:0] step;
    logic       absorb;
    logic       first;
    logic       last;
  } kec_ctl_t;

  localparam logic [23:0][63:0] KecRc = {
    64'h8000000080008008, 64'h0000000080000001, 64'h8000000000008080, 64'h8000000080008081,
    64'h800000008000000a, 64'h000000000000800a, 64'h8000000000000080, 64'h8000000000008002,
    64'h8000000000008003, 64'h8000000000008089, 64'h800000000000008b, 64'h000000008000808b,
    64'h000000008000000a, 64'h0000000080008009, 64'h0000000000000088, 64'h000000000000008a,
    64'h8000000000008009, 64'h8000000080008081, 64'h0000000080000001, 64'h000000000000808b,
    64'h8000000080008000, 64'h800000000000808a, 64'h0000000000008082, 64'h0000000000000001
  };

  // RIPEMD-160 rows. A block is 40 step rows, each with two steps of both
  // lines, and one feed-forward row.
  localparam int unsigned RmdSteps = 80;
  localparam int unsigned RmdStepRows = 40;
  localparam int unsigned RmdBlockRows = 41;
  localparam int unsigned RmdChainWords = 5;
  localparam int unsigned RmdSegmentGroups = 10;
  localparam int unsigned RmdTailGroup = 40;
  localparam logic [4:0][31:0] RmdIv = {
    32'hc3d2e1f0, 32'h10325476, 32'h98badcfe, 32'hefcdab89, 32'h67452301
  };
  localparam logic [4:0][31:0] RmdKLeft = {
    32'ha953fd4e, 32'h8f1bbcdc, 32'h6ed9eba1, 32'h5a827999, 32'h00000000
  };
  localparam logic [4:0][31:0] RmdKRight = {
    32'h00000000, 32'h7a6d76e9, 32'h6d703ef3, 32'h5c4dd124, 32'h50a28be6
  };

  // logUp helper columns. Helper cells live in BabyBear's degree-4
  // extension F_p[x]/(x^4 - 11), four base cells per extension cell with the
  // coefficient of x^0 first. The inverse table holds 1/(alpha - v_i) for
  // every entry, in the banks and lines of gw_mult's counters.
  localparam int unsigned ExtDegree = 4;
  localparam int unsigned BaseW = 31;
  localparam int unsigned ExtW = ExtDegree * BaseW;
  localparam logic [BaseW-1:0] ExtNonResidue = 31'd11;
  localparam int unsigned LogupSlotW = 6;
  localparam int unsigned LogupPairs = LkpLanes / 2;

  typedef logic [BaseW-1:0] base_t;
  typedef base_t [ExtDegree-1:0] ext_t;

endpackage
