// fl_lzc_chk: bound checker for fl_lzc (combinational, deferred immediate
// assertions).
//
// valid equals |in; when valid, cnt is the index of the lowest set bit: in[cnt]
// is set and no lower bit is; when not valid, cnt reads all ones.
module fl_lzc_chk #(
    parameter integer N = 8
) (
    input wire [                           N-1:0] in,
    input wire [((N > 1) ? $clog2(N) : 1) - 1:0] cnt,
    input wire                                    valid
);

    int ref_cnt;

    always_comb begin
        ref_cnt = -1;
        for (int i = N - 1; i >= 0; i--) begin
            if (in[i]) begin
                ref_cnt = i;
            end
        end
    end

    always_comb begin
        a_valid :
        assert final (valid == (in != '0))
        else $error("fl_lzc_chk: valid does not match the input");
        a_cnt :
        assert final (!valid || (int'(cnt) == ref_cnt))
        else $error("fl_lzc_chk: cnt %0d, lowest set bit %0d of %b", cnt, ref_cnt, in);
        a_cnt_empty :
        assert final (valid || (cnt == '1))
        else $error("fl_lzc_chk: cnt not all ones with no bit set");
    end

endmodule
