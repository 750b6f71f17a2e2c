typedef bit [LINE_ADDR_W-1:0] line_t;
typedef bit [LINE_W-1:0] line_data_t;

// channel indices for credit arrays
localparam int D2H_REQ = 0;
localparam int D2H_SNPRSP = 1;
localparam int D2H_DATA = 2;
localparam int D2H_RSP = 3;
localparam int H2D_RSP = 0;
localparam int H2D_SNP = 1;
localparam int H2D_DATA = 2;
localparam int H2D_REQ = 3;
localparam int CHANNELS = 4;

localparam int unsigned D2H_INITIAL_CREDITS[CHANNELS] = '{
    D2H_REQ_CREDITS,
    D2H_SNPRSP_CREDITS,
    D2H_DATA_CREDITS,
    D2H_RSP_CREDITS
};
localparam int unsigned H2D_INITIAL_CREDITS[CHANNELS] = '{
    H2D_RSP_CREDITS,
    H2D_SNP_CREDITS,
    H2D_DATA_CREDITS,
    H2D_REQ_CREDITS
};

typedef enum int {
  LINK_DOWN,
  LINK_RESETTING,
  LINK_UP
} link_phase_e;

// everything on the link in one cycle, as captured at the closing clock edge
typedef struct {
  longint unsigned   cycle;
  bit                reset;
  bit                d2h_req_valid;
  d2h_req_t          d2h_req;
  bit                d2h_snprsp_valid;
  d2h_snprsp_t       d2h_snprsp;
  bit                d2h_data_valid;
  d2h_data_t         d2h_data;
  bit                d2h_rsp_valid;
  d2h_rsp_t          d2h_rsp;
  bit                h2d_rsp_valid;
  h2d_rsp_t          h2d_rsp;
  bit                h2d_snp_valid;
  h2d_snp_t          h2d_snp;
  bit                h2d_data_valid;
  h2d_data_t         h2d_data;
  bit                h2d_req_valid;
  h2d_req_t          h2d_req;
  bit [CHANNELS-1:0] d2h_credit;
  bit [CHANNELS-1:0] h2d_credit;
} link_cycle_t;

function automatic link_tag_t make_tag(bit victim, int unsigned bank, int unsigned index,
                                       int unsigned gen);
  link_tag_t tag;
  tag.victim = victim;
  tag.bank = BANK_IDX_W'(bank);
  tag.index = MSHR_IDX_W'(index);
  tag.gen = MSHR_GEN_W'(gen);
  return tag;
endfunction

function automatic string tag_name(link_tag_t tag);
  return $sformatf("%s%0d.%0d.g%0d", tag.victim ? "v" : "m", tag.bank, tag.index, tag.gen);
endfunction

function automatic string d2h_req_name(bit [3:0] op);
  case (op)
    DREQ_RD_SHARED: return "RdShared";
    DREQ_RD_OWN: return "RdOwn";
    DREQ_UPGRADE: return "Upgrade";
    DREQ_DIRTY_EVICT: return "DirtyEvict";
    DREQ_WB_CLEAN: return "WbClean";
    DREQ_BIAS_ACQ: return "BiasAcquire";
    DREQ_LINK_RESET: return "LinkReset";
    default: return $sformatf("reserved(%0d)", op);
  endcase
endfunction

function automatic string h2d_rsp_name(bit [3:0] op);
  case (op)
    HRSP_GRANT_S: return "GrantS";
    HRSP_GRANT_E: return "GrantE";
    HRSP_GRANT_M: return "GrantM";
    HRSP_RETRY: return "Retry";
    HRSP_WB_ACK: return "WbAck";
    HRSP_BIAS_GRANT: return "BiasGrant";
    HRSP_LINK_RESET_ACK: return "LinkResetAck";
    default: return $sformatf("reserved(%0d)", op);
  endcase
endfunction

function automatic string snoop_name(bit [1:0] op);
  case (op)
    SNP_INV: return "SnpInv";
    SNP_SHARED: return "SnpShared";
    default: return $sformatf("reserved(%0d)", op);
  endcase
endfunction

function automatic string snoop_response_name(bit [1:0] op);
  case (op)
    SRSP_I: return "RspI";
    SRSP_S: return "RspS";
    SRSP_I_FWD_M: return "RspIFwdM";
    default: return "RspSFwdM";
  endcase
endfunction

function automatic string state_name(mesi_e state);
  case (state)
    MESI_I:  return "I";
    MESI_S:  return "S";
    MESI_E:  return "E";
    default: return "M";
  endcase
endfunction

// 0 invalid, 1 read-only, 2 writable
function automatic int unsigned state_level(mesi_e state);
  return state == MESI_I ? 0 : state == MESI_S ? 1 : 2;
endfunction

function automatic longint unsigned mix64(longint unsigned value);
  value ^= value >> 30;
  value *= 64'hbf58_476d_1ce4_e5b9;
  value ^= value >> 27;
  value *= 64'h94d0_49bb_1331_11eb;
  value ^= value >> 31;
  return value;
endfunction

// initial memory contents: any line has a known value derived from the seed
function automatic bit [511:0] initial_line(longint unsigned seed, bit [41:0] line);
  bit [511:0] value;
  longint unsigned base;
  base = mix64(seed ^ (longint'(line) * 64'h9e37_79b9_7f4a_7c15));
  for (int word = 0; word < 8; word++) begin
    value[word*64+:64] = mix64(base + longint'(word));
  end
  return value;
endfunction

function automatic bit [511:0] mask_to_bits(bit [63:0] mask);
  bit [511:0] bits;
  for (int index = 0; index < 64; index++) begin
    bits[index*8+:8] = {8{mask[index]}};
  end
  return bits;
endfunction

function automatic bit [511:0] merge_line(bit [511:0] old_data, bit [511:0] new_data,
                                          bit [63:0] mask);
  bit [511:0] bits;
  bits = mask_to_bits(mask);
  return (old_data & ~bits) | (new_data & bits);
endfunction
