// Hsiao (72,64) parity-check rows, one 64-bit data mask per check bit.
// Data columns 0 to 55 are the weight-3 patterns in lexicographic order and
// columns 56 to 63 the cyclic weight-5 patterns, so every row has weight 26.
localparam integer RSF_SECDED_DATA_W = 64;
localparam integer RSF_SECDED_CHECK_W = 8;
localparam [RSF_SECDED_CHECK_W*RSF_SECDED_DATA_W-1:0] RSF_SECDED_H = {
  64'hf8ed348d221a4420,
  64'h7cdaaa4a91152210,
  64'h3eb65926488c9108,
  64'h1f71c711c4438884,
  64'h8f0fc0f03c207842,
  64'hc7003ff003e007c1,
  64'he300000fffe0003f,
  64'hf1000000001fffff
};
