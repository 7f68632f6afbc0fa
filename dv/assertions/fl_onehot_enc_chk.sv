// fl_onehot_enc_chk: bound checker for fl_onehot_enc (combinational, deferred
// immediate assertions).
//
// Usage: the input is one-hot or zero. Behaviour: valid equals |onehot and idx
// is the index of the set bit.
module fl_onehot_enc_chk #(
    parameter integer N = 8
) (
    input wire [                           N-1:0] onehot,
    input wire [((N > 1) ? $clog2(N) : 1) - 1:0] idx,
    input wire                                    valid
);

    always_comb begin
        a_input_onehot :
        assert final ($onehot0(onehot))
        else $error("fl_onehot_enc_chk: input %b is not one-hot", onehot);
        a_valid :
        assert final (valid == (onehot != '0))
        else $error("fl_onehot_enc_chk: valid does not match the input");
        a_idx :
        assert final (!valid || !$onehot(onehot) || onehot[idx])
        else $error("fl_onehot_enc_chk: idx %0d does not match %b", idx, onehot);
    end

endmodule
