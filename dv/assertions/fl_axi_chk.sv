// fl_axi_chk: AXI4 protocol checker for one slave port of fl_ddrc, on the port clock.
//
// Master obligations (labels m_*; a failure is a testbench bug): AW, W and AR valid held until
// ready with a stable payload; WLAST on beat AWLEN+1 of every write burst (W may lead AW);
// burst rules of AMBA AXI4 (AMBA AXI and ACE Protocol Specification, A3.4): no reserved burst
// type, a size no wider than the data bus, FIXED at most 16 beats, WRAP of 2, 4, 8 or 16 beats
// from an address aligned to the size, no INCR burst across a 4 KB boundary; WSTRB only on the
// byte lanes of its beat (A3.4.3: narrow beats, every beat of a FIXED burst on the lanes of its
// address). Reset rules (A3.1.2): while ARESETn is low, AWVALID, WVALID and ARVALID (master)
// and BVALID and RVALID (slave) are low; checked by plain procedural checks that the assertion
// control does not switch off, so they hold through every reset.
// Slave obligations (labels s_*): B and R valid held until ready with a stable payload; every
// B and R carries an ID that is outstanding; B only after the burst's AW and last W beat and,
// per the architecture's ordering rules, in AW order; RLAST exactly on beat ARLEN+1 of the
// oldest outstanding burst of its ID (a per-ID queue of accepted lengths); R beats never
// exceed the accepted AR beats; at most RD_OUT read and WR_OUT write bursts accepted and not
// yet answered (last R beat, B) at any time.
// Capacity of the checker itself (labels c_*): W may lead AW by fewer than WQD bursts.
// rst must cover the raw AXI reset as well as the port's synchronized reset (masters drop
// their valids as soon as ARESETn falls) and every other reset of the slave's outputs.
module fl_axi_chk #(
    parameter integer AXI_DATA_W = 128,
    parameter integer AXI_ID_W   = 8,
    parameter integer AXI_ADDR_W = 40,
    parameter integer RD_OUT     = 16,
    parameter integer WR_OUT     = 16
) (
    input wire                    aclk,
    input wire                    aresetn,
    input wire                    rst,
    // write address
    input wire [  AXI_ID_W-1:0]   awid,
    input wire [AXI_ADDR_W-1:0]   awaddr,
    input wire [           7:0]   awlen,
    input wire [           2:0]   awsize,
    input wire [           1:0]   awburst,
    input wire                    awlock,
    input wire [           3:0]   awcache,
    input wire [           2:0]   awprot,
    input wire [           3:0]   awqos,
    input wire                    awvalid,
    input wire                    awready,
    // write data
    input wire [AXI_DATA_W-1:0]   wdata,
    input wire [AXI_DATA_W/8-1:0] wstrb,
    input wire                    wlast,
    input wire                    wvalid,
    input wire                    wready,
    // write response
    input wire [  AXI_ID_W-1:0]   bid,
    input wire [           1:0]   bresp,
    input wire                    bvalid,
    input wire                    bready,
    // read address
    input wire [  AXI_ID_W-1:0]   arid,
    input wire [AXI_ADDR_W-1:0]   araddr,
    input wire [           7:0]   arlen,
    input wire [           2:0]   arsize,
    input wire [           1:0]   arburst,
    input wire                    arlock,
    input wire [           3:0]   arcache,
    input wire [           2:0]   arprot,
    input wire [           3:0]   arqos,
    input wire                    arurgent,
    input wire                    arvalid,
    input wire                    arready,
    // read data
    input wire [  AXI_ID_W-1:0]   rid,
    input wire [AXI_DATA_W-1:0]   rdata,
    input wire [           1:0]   rresp,
    input wire                    rlast,
    input wire                    rvalid,
    input wire                    rready
);

    localparam integer NID   = 1 << AXI_ID_W;
    // Per-ID read queue: more entries than RD_OUT so that one burst too many is still counted
    // (s_rd_out_limit fires before the queue could wrap).
    localparam integer RQ_AW = $clog2(RD_OUT) + 1;
    localparam integer RQD   = 1 << RQ_AW;
    // Write bursts in AW order and completed W bursts, indexed by burst number.
    localparam integer WQ_AW = $clog2(WR_OUT) + 3;
    localparam integer WQD   = 1 << WQ_AW;

    wire aw_hs = awvalid && awready;
    wire w_hs  = wvalid && wready;
    wire b_hs  = bvalid && bready;
    wire ar_hs = arvalid && arready;
    wire r_hs  = rvalid && rready;

    // ---------------------------------------------------------------- read bookkeeping
    logic [       7:0] rd_len_mem [NID*RQD];
    logic [RQ_AW:0]    rd_wp      [NID];
    logic [RQ_AW:0]    rd_rp      [NID];
    logic [       8:0] rd_beat    [NID];
    int unsigned       ar_acc;      // AR bursts accepted
    int unsigned       r_done;      // read bursts completed (last beat taken)
    longint unsigned   ar_beats;    // beats of all accepted AR bursts
    longint unsigned   r_beats;     // R beats taken

    logic [RQ_AW:0]    r_out_id;    // outstanding bursts of rid
    logic [       7:0] r_head_len;  // ARLEN of the oldest outstanding burst of rid
    logic              r_last_exp;  // this R beat must be the last of its burst

    assign r_out_id   = rd_wp[rid] - rd_rp[rid];
    assign r_head_len = rd_len_mem[int'(rid) * RQD + int'(rd_rp[rid][RQ_AW-1:0])];
    assign r_last_exp = ({1'b0, r_head_len} == rd_beat[rid]);

    always_ff @(posedge aclk) begin
        if (rst) begin
            for (int i = 0; i < NID; i++) begin
                rd_wp[i]   <= '0;
                rd_rp[i]   <= '0;
                rd_beat[i] <= '0;
            end
            ar_acc   <= 0;
            r_done   <= 0;
            ar_beats <= 0;
            r_beats  <= 0;
        end else begin
            if (ar_hs) begin
                rd_len_mem[int'(arid)*RQD+int'(rd_wp[arid][RQ_AW-1:0])] <= arlen;
                rd_wp[arid] <= rd_wp[arid] + 1'b1;
                ar_acc      <= ar_acc + 1;
                ar_beats    <= ar_beats + longint'(arlen) + 1;
            end
            if (r_hs) begin
                r_beats <= r_beats + 1;
                if (r_last_exp) begin
                    rd_rp[rid]   <= rd_rp[rid] + 1'b1;
                    rd_beat[rid] <= '0;
                    r_done       <= r_done + 1;
                end else begin
                    rd_beat[rid] <= rd_beat[rid] + 1'b1;
                end
            end
        end
    end

    // ---------------------------------------------------------------- write bookkeeping
    logic [       7:0] aw_len_mem [WQD];
    logic [AXI_ID_W-1:0] aw_id_mem[WQD];
    logic [       7:0] w_len_mem  [WQD];
    int unsigned       wr_id_cnt  [NID];  // AW accepted minus B taken, per ID
    int unsigned       aw_acc;            // AW bursts accepted
    int unsigned       w_done;            // W bursts completed (WLAST taken)
    int unsigned       b_done;            // B responses taken
    logic [       8:0] w_beat;            // beats of the current W burst taken so far

    // Length of the AW burst the current W burst belongs to, when that AW is known: already
    // accepted, or accepted in this very cycle.
    logic              w_len_known;
    logic [       7:0] w_cur_len;

    always_comb begin
        w_len_known = 1'b0;
        w_cur_len   = 8'd0;
        if (aw_acc > w_done) begin
            w_len_known = 1'b1;
            w_cur_len   = aw_len_mem[w_done[WQ_AW-1:0]];
        end else if (aw_hs && aw_acc == w_done) begin
            w_len_known = 1'b1;
            w_cur_len   = awlen;
        end
    end

    always_ff @(posedge aclk) begin
        if (rst) begin
            for (int i = 0; i < NID; i++) begin
                wr_id_cnt[i] <= 0;
            end
            aw_acc <= 0;
            w_done <= 0;
            b_done <= 0;
            w_beat <= '0;
        end else begin
            if (aw_hs) begin
                aw_len_mem[aw_acc[WQ_AW-1:0]] <= awlen;
                aw_id_mem[aw_acc[WQ_AW-1:0]]  <= awid;
                aw_acc                        <= aw_acc + 1;
            end
            if (w_hs) begin
                if (wlast) begin
                    w_len_mem[w_done[WQ_AW-1:0]] <= w_beat[7:0];
                    w_done                       <= w_done + 1;
                    w_beat                       <= '0;
                end else begin
                    w_beat <= w_beat + 1'b1;
                end
            end
            if (b_hs) begin
                b_done <= b_done + 1;
            end
            // Per-ID count; an AW and a B of the same ID in one cycle cancel.
            for (int i = 0; i < NID; i++) begin
                wr_id_cnt[i] <= wr_id_cnt[i] + ((aw_hs && int'(awid) == i) ? 1 : 0)
                    - ((b_hs && int'(bid) == i) ? 1 : 0);
            end
        end
    end

    // ---------------------------------------------------------------- burst rules
    localparam integer BUS_BYTES = AXI_DATA_W / 8;
    localparam integer LANE_W    = $clog2(BUS_BYTES);
    localparam logic [1:0] BURST_FIXED = 2'b00;
    localparam logic [1:0] BURST_INCR  = 2'b01;
    localparam logic [1:0] BURST_WRAP  = 2'b10;
    localparam logic [1:0] BURST_RSVD  = 2'b11;
    localparam integer PAGE_BITS = 12;  // 4 KB

    // 1 when a request (addr, len, size, burst) breaks a burst rule of A3.4.
    function automatic logic burst_bad(input logic [AXI_ADDR_W-1:0] addr, input logic [7:0] len,
                                       input logic [2:0] size, input logic [1:0] burst);
        logic [AXI_ADDR_W:0] nb;
        logic [AXI_ADDR_W:0] first;
        logic [AXI_ADDR_W:0] last;
        nb    = (AXI_ADDR_W + 1)'(1) << size;
        first = {1'b0, addr} & ~(nb - 1'b1);
        last  = first + nb * ((AXI_ADDR_W + 1)'(len) + 1'b1) - 1'b1;
        burst_bad = (burst == BURST_RSVD) || ((1 << size) > BUS_BYTES) ||
            (burst == BURST_FIXED && len > 8'd15) ||
            (burst == BURST_WRAP && !(len == 8'd1 || len == 8'd3 || len == 8'd7 ||
                                      len == 8'd15)) ||
            (burst == BURST_WRAP && (({1'b0, addr} & (nb - 1'b1)) != '0)) ||
            (burst == BURST_INCR && (first[AXI_ADDR_W:PAGE_BITS] != last[AXI_ADDR_W:PAGE_BITS]));
    endfunction

    // Byte lanes of beat n of a burst (A3.4.3).
    function automatic logic [BUS_BYTES-1:0] beat_lanes(input logic [AXI_ADDR_W-1:0] addr,
                                                        input logic [7:0] len,
                                                        input logic [2:0] size,
                                                        input logic [1:0] burst,
                                                        input logic [8:0] n);
        logic [AXI_ADDR_W:0] nb;
        logic [AXI_ADDR_W:0] total;
        logic [AXI_ADDR_W:0] a;
        logic [AXI_ADDR_W:0] al;
        int lo;
        int hi;
        nb    = (AXI_ADDR_W + 1)'(1) << size;
        total = nb * ((AXI_ADDR_W + 1)'(len) + 1'b1);
        if (burst == BURST_FIXED || n == 9'd0) begin
            a = {1'b0, addr};
        end else if (burst == BURST_WRAP) begin
            a = ({1'b0, addr} & ~(total - 1'b1)) |
                (({1'b0, addr} + nb * (AXI_ADDR_W + 1)'(n)) & (total - 1'b1));
        end else begin
            a = ({1'b0, addr} & ~(nb - 1'b1)) + nb * (AXI_ADDR_W + 1)'(n);
        end
        al = a & ~(nb - 1'b1);
        lo = int'(a[LANE_W-1:0]);
        hi = int'(al[LANE_W-1:0]) + int'(nb) - 1;
        beat_lanes = '0;
        for (int j = 0; j < BUS_BYTES; j++) begin
            beat_lanes[j] = (j >= lo) && (j <= hi);
        end
    endfunction

    // Request of the W burst in progress (AW known: accepted, or accepted in this cycle).
    logic [AXI_ADDR_W-1:0] aw_addr_mem  [WQD];
    logic [           2:0] aw_size_mem  [WQD];
    logic [           1:0] aw_burst_mem [WQD];
    logic [AXI_ADDR_W-1:0] w_cur_addr;
    logic [           2:0] w_cur_size;
    logic [           1:0] w_cur_burst;
    logic [BUS_BYTES-1:0]  w_lanes;

    always_ff @(posedge aclk) begin
        if (aw_hs) begin
            aw_addr_mem[aw_acc[WQ_AW-1:0]]  <= awaddr;
            aw_size_mem[aw_acc[WQ_AW-1:0]]  <= awsize;
            aw_burst_mem[aw_acc[WQ_AW-1:0]] <= awburst;
        end
    end

    always_comb begin
        if (aw_acc > w_done) begin
            w_cur_addr  = aw_addr_mem[w_done[WQ_AW-1:0]];
            w_cur_size  = aw_size_mem[w_done[WQ_AW-1:0]];
            w_cur_burst = aw_burst_mem[w_done[WQ_AW-1:0]];
        end else begin
            w_cur_addr  = awaddr;
            w_cur_size  = awsize;
            w_cur_burst = awburst;
        end
        w_lanes = beat_lanes(w_cur_addr, w_cur_len, w_cur_size, w_cur_burst, w_beat);
    end

    m_aw_burst_rules :
    assert property (@(posedge aclk) disable iff (rst) awvalid |->
        !burst_bad(awaddr, awlen, awsize, awburst))
    else $error("fl_axi_chk: AW breaks a burst rule: addr 0x%0h len %0d size %0d burst %0d",
                awaddr, awlen, awsize, awburst);
    m_ar_burst_rules :
    assert property (@(posedge aclk) disable iff (rst) arvalid |->
        !burst_bad(araddr, arlen, arsize, arburst))
    else $error("fl_axi_chk: AR breaks a burst rule: addr 0x%0h len %0d size %0d burst %0d",
                araddr, arlen, arsize, arburst);
    m_w_strb_lanes :
    assert property (@(posedge aclk) disable iff (rst) wvalid && w_len_known |->
        (wstrb & ~w_lanes) == '0)
    else $error("fl_axi_chk: WSTRB 0x%0h outside the byte lanes 0x%0h of W beat %0d", wstrb,
                w_lanes, w_beat);

    // ---------------------------------------------------------------- reset rules
    // Not at time 0: before the first clock edge nothing has been driven yet.
    always @(posedge aclk) begin
        if ($time != 0 && aresetn === 1'b0 && (awvalid || wvalid || arvalid)) begin
            $error("fl_axi_chk: master VALID in reset (AWVALID %0d WVALID %0d ARVALID %0d)",
                   awvalid, wvalid, arvalid);
        end
        if ($time != 0 && aresetn === 1'b0 && (bvalid || rvalid)) begin
            $error("fl_axi_chk: slave VALID high during reset (BVALID %0d RVALID %0d)", bvalid,
                   rvalid);
        end
    end

    // ---------------------------------------------------------------- master obligations
    m_aw_valid_hold :
    assert property (@(posedge aclk) disable iff (rst) awvalid && !awready |=> awvalid)
    else $error("fl_axi_chk: AWVALID dropped before AWREADY");
    m_aw_stable :
    assert property (@(posedge aclk) disable iff (rst) awvalid && !awready |=>
        $stable({awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos}))
    else $error("fl_axi_chk: AW payload changed while AWVALID waited for AWREADY");
    m_w_valid_hold :
    assert property (@(posedge aclk) disable iff (rst) wvalid && !wready |=> wvalid)
    else $error("fl_axi_chk: WVALID dropped before WREADY");
    m_w_stable :
    assert property (@(posedge aclk) disable iff (rst) wvalid && !wready |=>
        $stable({wdata, wstrb, wlast}))
    else $error("fl_axi_chk: W payload changed while WVALID waited for WREADY");
    m_ar_valid_hold :
    assert property (@(posedge aclk) disable iff (rst) arvalid && !arready |=> arvalid)
    else $error("fl_axi_chk: ARVALID dropped before ARREADY");
    m_ar_stable :
    assert property (@(posedge aclk) disable iff (rst) arvalid && !arready |=>
        $stable({arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos,
                 arurgent}))
    else $error("fl_axi_chk: AR payload changed while ARVALID waited for ARREADY");
    m_w_last :
    assert property (@(posedge aclk) disable iff (rst) wvalid && w_len_known |->
        wlast == ({1'b0, w_cur_len} == w_beat))
    else $error("fl_axi_chk: WLAST %0d on W beat %0d of a burst with AWLEN %0d", wlast, w_beat,
                w_cur_len);
    m_w_count :
    assert property (@(posedge aclk) disable iff (rst) w_len_known |->
        w_beat <= {1'b0, w_cur_len})
    else $error("fl_axi_chk: %0d W beats taken for a burst with AWLEN %0d", w_beat, w_cur_len);
    m_aw_len_w :
    assert property (@(posedge aclk) disable iff (rst) aw_hs && aw_acc < w_done |->
        awlen == w_len_mem[aw_acc[WQ_AW-1:0]])
    else $error("fl_axi_chk: AWLEN %0d, but its W burst (sent first) had %0d beats", awlen,
                w_len_mem[aw_acc[WQ_AW-1:0]] + 1);

    // ---------------------------------------------------------------- slave obligations
    s_b_valid_hold :
    assert property (@(posedge aclk) disable iff (rst) bvalid && !bready |=> bvalid)
    else $error("fl_axi_chk: BVALID dropped before BREADY");
    s_b_stable :
    assert property (@(posedge aclk) disable iff (rst) bvalid && !bready |=>
        $stable({bid, bresp}))
    else $error("fl_axi_chk: B payload changed while BVALID waited for BREADY");
    s_r_valid_hold :
    assert property (@(posedge aclk) disable iff (rst) rvalid && !rready |=> rvalid)
    else $error("fl_axi_chk: RVALID dropped before RREADY");
    s_r_stable :
    assert property (@(posedge aclk) disable iff (rst) rvalid && !rready |=>
        $stable({rid, rdata, rresp, rlast}))
    else $error("fl_axi_chk: R payload changed while RVALID waited for RREADY");

    s_b_outstanding :
    assert property (@(posedge aclk) disable iff (rst) bvalid |-> b_done < aw_acc)
    else $error("fl_axi_chk: B with no write burst outstanding (%0d AW, %0d B)", aw_acc,
                b_done);
    s_b_id_outstanding :
    assert property (@(posedge aclk) disable iff (rst) bvalid |-> wr_id_cnt[bid] != 0)
    else $error("fl_axi_chk: BID 0x%0h has no write burst outstanding", bid);
    s_b_after_wlast :
    assert property (@(posedge aclk) disable iff (rst) bvalid |-> b_done < w_done)
    else $error("fl_axi_chk: B before the last W beat of its burst (%0d W bursts, %0d B)",
                w_done, b_done);
    s_b_order :
    assert property (@(posedge aclk) disable iff (rst) bvalid && b_done < aw_acc |->
        bid == aw_id_mem[b_done[WQ_AW-1:0]])
    else $error("fl_axi_chk: BID 0x%0h out of AW order (expected 0x%0h)", bid,
                aw_id_mem[b_done[WQ_AW-1:0]]);
    s_wr_out_limit :
    assert property (@(posedge aclk) disable iff (rst) aw_acc - b_done <= WR_OUT)
    else $error("fl_axi_chk: %0d write bursts outstanding, limit %0d", aw_acc - b_done,
                WR_OUT);

    s_r_id_outstanding :
    assert property (@(posedge aclk) disable iff (rst) rvalid |-> r_out_id != 0)
    else $error("fl_axi_chk: RID 0x%0h has no read burst outstanding", rid);
    s_r_last :
    assert property (@(posedge aclk) disable iff (rst) rvalid && r_out_id != 0 |->
        rlast == r_last_exp)
    else $error("fl_axi_chk: RLAST %0d on beat %0d of RID 0x%0h, ARLEN %0d", rlast,
                rd_beat[rid], rid, r_head_len);
    s_r_beats_bound :
    assert property (@(posedge aclk) disable iff (rst) rvalid |-> r_beats < ar_beats)
    else $error("fl_axi_chk: R beat beyond the accepted AR beats (%0d of %0d)", r_beats + 1,
                ar_beats);
    s_rd_out_limit :
    assert property (@(posedge aclk) disable iff (rst) ar_acc - r_done <= RD_OUT)
    else $error("fl_axi_chk: %0d read bursts outstanding, limit %0d", ar_acc - r_done,
                RD_OUT);

    // ---------------------------------------------------------------- checker capacity
    c_w_lead :
    assert property (@(posedge aclk) disable iff (rst) w_done - aw_acc < WQD ||
        aw_acc >= w_done)
    else $error("fl_axi_chk: W leads AW by more bursts than the checker tracks");

endmodule
