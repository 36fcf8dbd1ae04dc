rtl/enc/bgn_enc_disp.v
rtl/enc/bgn_enc_front.v
rtl/enc/bgn_enc_solve.v
rtl/enc/bgn_enc_pack.v
rtl/enc/bgn_enc_buf.v
rtl/enc/bgn_enc.v
