// =============================================================================
// dnb_apb_merge.vh : byte strobe merge of an APB register write
// =============================================================================

function [DNB_APB_DW-1:0] merge_bytes;
  input [DNB_APB_DW-1:0] old_value;
  input [DNB_APB_DW-1:0] new_value;
  input [DNB_APB_DW/8-1:0] strobe;
  integer byte_index;
  begin
    merge_bytes = old_value;
    for (byte_index = 0; byte_index < DNB_APB_DW / 8; byte_index = byte_index + 1) begin
      if (strobe[byte_index]) begin
        merge_bytes[byte_index*8+:8] = new_value[byte_index*8+:8];
      end
    end
  end
endfunction
