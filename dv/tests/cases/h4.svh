// =============================================================================
// h4.svh : four hard ranks of two ports each
// =============================================================================
//
// Port 2r and 2r+1 share hard rank r. The even port of each pair owns banks 0
// and 1 of every bank group, the odd port banks 2 and 3. Each hard port has an
// 8 GiB window.

localparam logic [vd_pkg::NumRanks-1:0] MapRankHard = 4'b1111;

localparam logic [15:0][3:0] MapBanksEven = {
  4'hd, 4'h9, 4'h5, 4'h1, 4'hc, 4'h8, 4'h4, 4'h0, 4'hd, 4'h9, 4'h5, 4'h1, 4'hc, 4'h8, 4'h4, 4'h0
};
localparam logic [15:0][3:0] MapBanksOdd = {
  4'hf, 4'hb, 4'h7, 4'h3, 4'he, 4'ha, 4'h6, 4'h2, 4'hf, 4'hb, 4'h7, 4'h3, 4'he, 4'ha, 4'h6, 4'h2
};

localparam vd_reg_pkg::port_cfg_t [vd_pkg::NumPorts-1:0] MapPorts = '{
    7: '{
        enable: 1'b1,
        hard: 1'b1,
        rank: 2'd3,
        banks_log2: 3'd3,
        size_log2: 6'd33,
        base: 20'hE0000,
        bank_tbl: MapBanksOdd
    },
    6: '{
        enable: 1'b1,
        hard: 1'b1,
        rank: 2'd3,
        banks_log2: 3'd3,
        size_log2: 6'd33,
        base: 20'hC0000,
        bank_tbl: MapBanksEven
    },
    5: '{
        enable: 1'b1,
        hard: 1'b1,
        rank: 2'd2,
        banks_log2: 3'd3,
        size_log2: 6'd33,
        base: 20'hA0000,
        bank_tbl: MapBanksOdd
    },
    4: '{
        enable: 1'b1,
        hard: 1'b1,
        rank: 2'd2,
        banks_log2: 3'd3,
        size_log2: 6'd33,
        base: 20'h80000,
        bank_tbl: MapBanksEven
    },
    3: '{
        enable: 1'b1,
        hard: 1'b1,
        rank: 2'd1,
        banks_log2: 3'd3,
        size_log2: 6'd33,
        base: 20'h60000,
        bank_tbl: MapBanksOdd
    },
    2: '{
        enable: 1'b1,
        hard: 1'b1,
        rank: 2'd1,
        banks_log2: 3'd3,
        size_log2: 6'd33,
        base: 20'h40000,
        bank_tbl: MapBanksEven
    },
    1: '{
        enable: 1'b1,
        hard: 1'b1,
        rank: 2'd0,
        banks_log2: 3'd3,
        size_log2: 6'd33,
        base: 20'h20000,
        bank_tbl: MapBanksOdd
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

// No soft rank, so the soft map is unused
localparam vd_reg_pkg::soft_map_t MapSoft = '{
    col_pos: 6'd0,
    bg_pos: 6'd7,
    ba_pos: 6'd9,
    rank_pos: 6'd11,
    row_pos: 6'd11,
    rank_bits: 2'd0,
    rank_tbl: 8'b00_00_00_00
};
