// =============================================================================
// wrwr4.svh : four hard ports, one on each rank
// =============================================================================
//
// Port r is alone on rank r and owns banks 0 and 1 of every bank group.

localparam logic [vd_pkg::NumRanks-1:0] MapRankHard = 4'b1111;

localparam logic [15:0][3:0] MapBanksEven = {
  4'hd, 4'h9, 4'h5, 4'h1, 4'hc, 4'h8, 4'h4, 4'h0, 4'hd, 4'h9, 4'h5, 4'h1, 4'hc, 4'h8, 4'h4, 4'h0
};

localparam vd_reg_pkg::port_cfg_t [vd_pkg::NumPorts-1:0] MapPorts = '{
    7: '0,
    6: '0,
    5: '0,
    4: '0,
    3: '{
        enable: 1'b1,
        hard: 1'b1,
        rank: 2'd3,
        banks_log2: 3'd3,
        size_log2: 6'd33,
        base: 20'h60000,
        bank_tbl: MapBanksEven
    },
    2: '{
        enable: 1'b1,
        hard: 1'b1,
        rank: 2'd2,
        banks_log2: 3'd3,
        size_log2: 6'd33,
        base: 20'h40000,
        bank_tbl: MapBanksEven
    },
    1: '{
        enable: 1'b1,
        hard: 1'b1,
        rank: 2'd1,
        banks_log2: 3'd3,
        size_log2: 6'd33,
        base: 20'h20000,
        bank_tbl: MapBanksEven
    },
    0: '{
        enable: 1'b1,
        hard: 1'b1,
        rank: 2'd0,
        banks_log2: 3'd3,
        size_log2: 6'd33,
        base: 20'h00000,
        bank_tbl: MapBanksEven
    }
};

localparam vd_reg_pkg::soft_map_t MapSoft = '0;
