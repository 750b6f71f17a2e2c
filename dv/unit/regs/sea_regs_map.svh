// register map from the interface specification, sections Registers and Fields
typedef enum {
  ACCESS_RO,
  ACCESS_RW,
  ACCESS_WO,
  ACCESS_W1C,
  ACCESS_WC
} sea_access_e;

class sea_reg_entry;
  string name;
  logic [APB_ADDR_W-1:0] offset;
  sea_access_e access;
  logic [31:0] reset;
  logic [31:0] mask;
  bit device_only;

  function new(string name, logic [APB_ADDR_W-1:0] offset, sea_access_e access, logic [31:0] reset,
               logic [31:0] mask, bit device_only = 1'b0);
    this.name        = name;
    this.offset      = offset;
    this.access      = access;
    this.reset       = reset;
    this.mask        = mask;
    this.device_only = device_only;
  endfunction
endclass

class sea_regs_map;
  sea_reg_entry entries[$];

  function void add(string name, logic [APB_ADDR_W-1:0] offset, sea_access_e access,
                    logic [31:0] reset, logic [31:0] mask, bit device_only = 1'b0);
    sea_reg_entry entry = new(name, offset, access, reset, mask, device_only);
    entries.push_back(entry);
  endfunction

  // CONFIG values from the field table: log2 codes of the build parameters
  function new(int unsigned capacity, int unsigned ways, int unsigned banks, bit device_mem,
               int unsigned ports, int unsigned mshrs, int unsigned engines, int unsigned walkers);
    logic [31:0] config0;
    logic [31:0] config1;
    config0 = 32'($clog2(capacity / 65536)) | (32'($clog2(ways) - 2) << 4) |
        (32'($clog2(banks)) << 8) | (32'(ports - 1) << 12) | (32'(device_mem) << 16);
    config1 = 32'(mshrs % 256) | (32'(engines) << 8) | (32'(walkers) << 16);
    add("ID", 12'h000, ACCESS_RO, 32'h5EAC0001, 32'h0);
    add("CONFIG0", 12'h004, ACCESS_RO, config0, 32'h0);
    add("CONFIG1", 12'h008, ACCESS_RO, config1, 32'h0);
    add("STATUS", 12'h010, ACCESS_RO, 32'h0, 32'h0);
    add("SWEEP", 12'h014, ACCESS_RO, 32'h0, 32'h0);
    add("HOST_BASE_LO", 12'h020, ACCESS_RW, 32'h0, 32'hffffffff);
    add("HOST_BASE_HI", 12'h024, ACCESS_RW, 32'h0, 32'h0000000f);
    add("HOST_LIMIT_LO", 12'h028, ACCESS_RW, 32'h0, 32'hffffffff);
    add("HOST_LIMIT_HI", 12'h02C, ACCESS_RW, 32'h0, 32'h0000000f);
    add("DEV_BASE_LO", 12'h030, ACCESS_RW, 32'h0, 32'hffffffff, 1'b1);
    add("DEV_BASE_HI", 12'h034, ACCESS_RW, 32'h0, 32'h0000000f, 1'b1);
    add("DEV_LIMIT_LO", 12'h038, ACCESS_RW, 32'h0, 32'hffffffff, 1'b1);
    add("DEV_LIMIT_HI", 12'h03C, ACCESS_RW, 32'h0, 32'h0000000f, 1'b1);
    add("BIAS_BASE_LO", 12'h040, ACCESS_RW, 32'h0, 32'hfffffff8, 1'b1);
    add("BIAS_BASE_HI", 12'h044, ACCESS_RW, 32'h0, 32'h0000ffff, 1'b1);
    add("PF_CTRL", 12'h050, ACCESS_RW, 32'h00400040, 32'h00ff0ff3);
    add("PF_DISTANCE", 12'h054, ACCESS_RW, 32'h0000C810, 32'h0000ff3f);
    add("MAINT_CMD", 12'h060, ACCESS_RW, 32'h0, 32'h00000013);
    add("MAINT_ADDR_LO", 12'h064, ACCESS_RW, 32'h0, 32'hffffffc0);
    add("MAINT_ADDR_HI", 12'h068, ACCESS_RW, 32'h0, 32'h0000ffff);
    add("MAINT_LINES", 12'h06C, ACCESS_RW, 32'h0, 32'h01ffffff);
    add("MAINT_SETWAY", 12'h070, ACCESS_RW, 32'h0, 32'h070fffff);
    add("MAINT_STATUS", 12'h074, ACCESS_W1C, 32'h0, 32'h0);
    add("FLIP_CMD", 12'h080, ACCESS_WO, 32'h0, 32'h0, 1'b1);
    add("FLIP_PAGE_LO", 12'h084, ACCESS_RW, 32'h0, 32'hffffffff, 1'b1);
    add("FLIP_PAGE_HI", 12'h088, ACCESS_RW, 32'h0, 32'h0000000f, 1'b1);
    add("FLIP_STATUS", 12'h08C, ACCESS_W1C, 32'h0, 32'h0, 1'b1);
    add("ERR_STATUS", 12'h100, ACCESS_W1C, 32'h0, 32'h0);
    add("ERR_TYPE", 12'h104, ACCESS_RO, 32'h0, 32'h0);
    add("ERR_ADDR_LO", 12'h108, ACCESS_RO, 32'h0, 32'h0);
    add("ERR_ADDR_HI", 12'h10C, ACCESS_RO, 32'h0, 32'h0);
    add("ERR_LOC", 12'h110, ACCESS_RO, 32'h0, 32'h0);
    add("ERR_SYNDROME", 12'h114, ACCESS_RO, 32'h0, 32'h0);
    add("ERR_CE_COUNT", 12'h118, ACCESS_WC, 32'h0, 32'h0);
    add("ERR_UE_COUNT", 12'h11C, ACCESS_WC, 32'h0, 32'h0);
    add("ERR_INJECT", 12'h120, ACCESS_RW, 32'h0, 32'h0f77f7ff);
    add("IRQ_STATUS", 12'h130, ACCESS_W1C, 32'h0, 32'h0);
    add("IRQ_ENABLE", 12'h134, ACCESS_RW, 32'h0, 32'h00000007);
    add("CNT_CTRL", 12'h1FC, ACCESS_WO, 32'h0, 32'h0);
    add("CNT_HIT", 12'h200, ACCESS_RO, 32'h0, 32'h0);
    add("CNT_MISS", 12'h204, ACCESS_RO, 32'h0, 32'h0);
    add("CNT_SNOOP", 12'h208, ACCESS_RO, 32'h0, 32'h0);
    add("CNT_WRITEBACK", 12'h20C, ACCESS_RO, 32'h0, 32'h0);
    add("CNT_RETRY", 12'h210, ACCESS_RO, 32'h0, 32'h0);
    add("CNT_PF_ISSUED", 12'h220, ACCESS_RO, 32'h0, 32'h0);
    add("CNT_PF_USED", 12'h224, ACCESS_RO, 32'h0, 32'h0);
    add("CNT_PF_LATE", 12'h228, ACCESS_RO, 32'h0, 32'h0);
    add("CNT_PF_UNUSED", 12'h22C, ACCESS_RO, 32'h0, 32'h0);
    add("CNT_DEMAND_MISS", 12'h230, ACCESS_RO, 32'h0, 32'h0);
    add("CNT_LAT_HIDDEN", 12'h234, ACCESS_RO, 32'h0, 32'h0);
    add("CNT_PF_DROPPED", 12'h238, ACCESS_RO, 32'h0, 32'h0);
  endfunction

  function bit mapped(logic [APB_ADDR_W-1:0] offset);
    foreach (entries[i]) if (entries[i].offset == offset) return 1'b1;
    return 1'b0;
  endfunction
endclass
