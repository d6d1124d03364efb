// FRAME FORMATS
localparam int MAX_LENGTH = 2000;
localparam int MIN_LENGTH = 14;
localparam int RTAG_OCTETS = 6;
localparam int STRIP_MIN_LENGTH = 20;  // a stripped frame keeps 14 octets
localparam bit [15:0] RTAG_ETHERTYPE = 16'hF1C1;
localparam bit [15:0] TPID_RESET = 16'h8100;
localparam bit [15:0] PLAIN_ETHERTYPE = 16'h88B5;  // local experimental, neither TPID nor R-TAG

// PORTS AND OUTPUTS
localparam int PORT_A = 0;
localparam int PORT_B = 1;
localparam int OUT_HOST = 2;  // scoreboard index after the two port outputs

// host receive tuser
localparam int HRX_LENGTH_LSB = 0;
localparam int HRX_PORT_BIT = 11;
localparam int HRX_HANDLE_LSB = 12;
localparam int HRX_HANDLE_VALID_BIT = 18;
localparam int HRX_SEQ_LSB = 19;
localparam int HRX_SEQ_VALID_BIT = 35;

// BUFFERS
localparam int WORD_OCTETS = 32;
localparam int BUFFER_WORDS = 256;
localparam int TX_FIFO_FRAMES = 32;
localparam int RX_BUFFER_FRAMES = 126;
localparam int DECISIONS_AHEAD = 4;  // passed frames taken by host receive, the one leaving included
localparam int FREE_CYCLES = 4;  // words free after the last beat has left
localparam int READ_AHEAD_WORDS = 3;  // words a buffer reads ahead of a stalled host
localparam int RETURN_WAIT_FRAMES = 8;  // frames of a port waiting to give words back that stop a skip
localparam int GAPLESS_MIN_LENGTH = 33;  // shortest frame taken without gaps
localparam int STREAMS = 64;

// TIMING
localparam int INIT_CYCLES = 80;
localparam int MILLISECOND_CYCLES = 390_625;
localparam int TICK_SPREAD_CYCLES = 2000;
localparam int OPERATION_NEAR_CYCLES = 16;
// The specification gives no bound from a frame's last beat to its decision
// under load. The model allows this much outside the tick window.
localparam int DECISION_CYCLES = 64;
localparam int GEN_RESET_NEAR_CYCLES = 16;  // octet 15 to the GEN_RESET access phase
localparam int COMMIT_SEEN_CYCLES = 8;  // SID_COMMIT access to octet 15
localparam int TPID_SEEN_CYCLES = 4;  // TPID access to the first beat
localparam int HTX_LATENCY_BOUND = 8;
localparam int HRX_LATENCY_BOUND = 16;
localparam int APB_WAIT_BOUND = 40;
localparam int APB_SPACED_WAIT_BOUND = 8;  // IND_CMD writes this far apart
localparam int IND_CMD_SPACING = 32;

// REGISTERS
localparam bit [11:0] REG_ID = 12'h000;
localparam bit [11:0] REG_STATUS = 12'h004;
localparam bit [11:0] REG_TPID = 12'h008;
localparam bit [11:0] REG_LERR_LO = 12'h010;
localparam bit [11:0] REG_LERR_HI = 12'h014;
localparam bit [11:0] REG_LERR_MASK_LO = 12'h018;
localparam bit [11:0] REG_LERR_MASK_HI = 12'h01C;
localparam bit [11:0] REG_SID_ADDR_LO = 12'h040;
localparam bit [11:0] REG_SID_ADDR_HI = 12'h044;
localparam bit [11:0] REG_SID_CTRL = 12'h048;
localparam bit [11:0] REG_SID_COMMIT = 12'h04C;
localparam bit [11:0] REG_SID_RD_INDEX = 12'h050;
localparam bit [11:0] REG_SID_RD_ADDR_LO = 12'h054;
localparam bit [11:0] REG_SID_RD_ADDR_HI = 12'h058;
localparam bit [11:0] REG_SID_RD_CTRL = 12'h05C;
localparam bit [11:0] REG_GEN_INDEX = 12'h060;
localparam bit [11:0] REG_GEN_SEQ = 12'h064;
localparam bit [11:0] REG_GEN_RESET = 12'h068;
localparam bit [11:0] REG_IND_HANDLE = 12'h080;
localparam bit [11:0] REG_IND_SELECT = 12'h084;
localparam bit [11:0] REG_IND_DATA = 12'h088;
localparam bit [11:0] REG_IND_CMD = 12'h08C;
localparam bit [11:0] REG_COUNTER_BASE = 12'h100;

localparam bit [31:0] ID_VALUE = 32'h4A4D4601;

// SID_CTRL fields
localparam int SID_VALID_BIT = 0;
localparam int SID_TRANSMIT_BIT = 1;
localparam int SID_RECEIVE_BIT = 2;
localparam int SID_KEY_BIT = 3;
localparam int SID_UNTAGGED_BIT = 4;
localparam int SID_MASK_LSB = 5;
localparam int SID_VID_LSB = 16;
localparam bit [31:0] SID_CTRL_BITS = 32'h0FFF_007F;

// indirect operations and selects
localparam int IND_READ = 0;
localparam int IND_WRITE = 1;
localparam int IND_RESET = 2;
localparam int IND_CLEAR = 3;
localparam int SEL_CFG0 = 0;
localparam int SEL_CFG1 = 1;
localparam int SEL_CFG2 = 2;
localparam int SEL_ST0 = 4;
localparam int SEL_COUNTER = 16;
localparam int STREAM_COUNTERS = 16;

// CFG0 fields
localparam int CFG0_EN_BIT = 0;
localparam int CFG0_ALG_BIT = 1;
localparam int CFG0_HL_LSB = 2;
localparam int CFG0_TNS_BIT = 8;
localparam int CFG0_IND_BIT = 9;
localparam int CFG0_LAT_BIT = 10;
localparam int CFG0_STRIP_BIT = 11;
localparam int CFG0_PATHS_LSB = 12;
localparam int CFG0_RESET_MS_LSB = 16;

// GLOBAL COUNTERS
localparam int CNT_HTX_FRAME = 0;
localparam int CNT_HTX_TAGGED = 1;
localparam int CNT_HTX_LONG = 2;
localparam int CNT_HTX_SHORT = 3;
localparam int CNT_HTX_LEN_ERR = 4;
localparam int CNT_HTX_NO_PORT = 5;
localparam int CNT_TXA_DOWN = 6;
localparam int CNT_TXA_FRAME = 8;
localparam int CNT_RXA_FRAME = 10;
localparam int CNT_RXA_BAD = 11;
localparam int CNT_RXA_LONG = 12;
localparam int CNT_RXA_RUNT = 13;
localparam int CNT_RXA_OVERFLOW = 14;
localparam int CNT_RXA_RESYNC = 15;
localparam int CNT_RXA_STALE = 16;
localparam int CNT_RXA_DISCARD = 17;
localparam int RX_COUNTER_STRIDE = 8;  // port B counters follow port A's
localparam int CNT_HRX_FRAME = 26;
localparam int GLOBAL_COUNTERS = 27;

function automatic string counter_name(int index);
  string names[GLOBAL_COUNTERS] = '{
      "HTX_FRAME",
      "HTX_TAGGED",
      "HTX_LONG",
      "HTX_SHORT",
      "HTX_LEN_ERR",
      "HTX_NO_PORT",
      "TXA_DOWN",
      "TXB_DOWN",
      "TXA_FRAME",
      "TXB_FRAME",
      "RXA_FRAME",
      "RXA_BAD",
      "RXA_LONG",
      "RXA_RUNT",
      "RXA_OVERFLOW",
      "RXA_RESYNC",
      "RXA_STALE",
      "RXA_DISCARD",
      "RXB_FRAME",
      "RXB_BAD",
      "RXB_LONG",
      "RXB_RUNT",
      "RXB_OVERFLOW",
      "RXB_RESYNC",
      "RXB_STALE",
      "RXB_DISCARD",
      "HRX_FRAME"
  };
  if (index < 0 || index >= GLOBAL_COUNTERS) return $sformatf("counter %0d", index);
  return names[index];
endfunction

// Receive counter of a port, from the port A index
function automatic int rx_counter(int port, int port_a_index);
  return port_a_index + port * RX_COUNTER_STRIDE;
endfunction

function automatic string port_name(int port);
  return port == PORT_A ? "A" : port == PORT_B ? "B" : "host";
endfunction
