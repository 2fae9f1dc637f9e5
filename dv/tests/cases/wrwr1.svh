// =============================================================================
// wrwr1.svh : four hard ports on one rank
// =============================================================================
//
// Ports 0 to 3 share rank 0 and own bank b of every bank group, b being the
// port number. The other ranks are hard and unused.

localparam logic [vd_pkg::NumRanks-1:0] MapRankHard = 4'b1111;

localparam vd_reg_pkg::port_cfg_t [vd_pkg::NumPorts-1:0] MapPorts = '{
    7: '0,
    6: '0,
    5: '0,
    4: '0,
    3: '{
        enable: 1'b1,
        hard: 1'b1,
        rank: 2'd0,
        banks_log2: 3'd2,
        size_log2: 6'd32,
        base: 20'h60000,
        bank_tbl: {48'h0, 16'hfb73}
    },
    2: '{
        enable: 1'b1,
        hard: 1'b1,
        rank: 2'd0,
        banks_log2: 3'd2,
        size_log2: 6'd32,
        base: 20'h40000,
        bank_tbl: {48'h0, 16'hea62}
    },
    1: '{
        enable: 1'b1,
        hard: 1'b1,
        rank: 2'd0,
        banks_log2: 3'd2,
        size_log2: 6'd32,
        base: 20'h20000,
        bank_tbl: {48'h0, 16'hd951}
    },
    0: '{
        enable: 1'b1,
        hard: 1'b1,
        rank: 2'd0,
        banks_log2: 3'd2,
        size_log2: 6'd32,
        base: 20'h00000,
        bank_tbl: {48'h0, 16'hc840}
    }
};

localparam vd_reg_pkg::soft_map_t MapSoft = '0;
