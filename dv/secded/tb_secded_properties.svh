// Buffer word code properties

`ifndef TB_SECDED_PROPERTIES_SVH
`define TB_SECDED_PROPERTIES_SVH

// Encode as the specification does
`define DND_SECDED_ENCODE_REFERENCE (check == tb_word_code_pkg::encode(data))

// Pass an intact word unchanged
`define DND_SECDED_INTACT \
  (!intact_corrected && !intact_uncorrectable && intact_data == data && intact_check == check)

// Correct one flip
`define DND_SECDED_SINGLE_FLAGGED (single_corrected && !single_uncorrectable)
`define DND_SECDED_SINGLE_DATA (single_data == data)
`define DND_SECDED_SINGLE_CHECK (single_check == check)

// Detect two flips and pass the word as read
`define DND_SECDED_DOUBLE_FLAGGED (double_uncorrectable && !double_corrected)
`define DND_SECDED_DOUBLE_DATA (double_data == double[tb_word_code_pkg::DATA_BITS-1:0])
`define DND_SECDED_DOUBLE_CHECK (double_check == double_encoded)

`endif
