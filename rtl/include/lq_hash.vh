// ============================================================================
// lq_hash.vh : set index hashes of the MAC and stream tables
// ============================================================================
// Functions, included inside module bodies. Each is one level of XOR, so a
// lookup key reaches the RAM address in the cycle it is formed.

// MAC table set: 11-bit XOR fold of the 60-bit key {VID, MAC}
function [10:0] lq_mac_hash;
  input [47:0] mac;
  input [11:0] vid;
  reg   [65:0] key;
  begin
    key         = {6'd0, vid, mac};
    lq_mac_hash = key[10:0] ^ key[21:11] ^ key[32:22] ^
                  key[43:33] ^ key[54:44] ^ key[65:55];
  end
endfunction

// stream table set: 8-bit XOR fold of the 61-bit key {source, VID, MAC}
function [7:0] lq_str_hash;
  input [47:0] mac;
  input [11:0] vid;
  input        source;
  reg   [63:0] key;
  begin
    key         = {3'd0, source, vid, mac};
    lq_str_hash = key[7:0] ^ key[15:8] ^ key[23:16] ^ key[31:24] ^
                  key[39:32] ^ key[47:40] ^ key[55:48] ^ key[63:56];
  end
endfunction
