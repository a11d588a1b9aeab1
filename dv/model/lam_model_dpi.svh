// Imports of the C reference model.

// SETUP
import "DPI-C" function void lam_model_reset(input int combine, input int half, input int ecc,
                                             input int cas128);
import "DPI-C" function void lam_model_set_bi(input int enabled);
import "DPI-C" function void lam_model_set_extent(input int extent, input int host_mask,
                                                  input int atomics_en);

// MEMORY IMAGE
// poison out of lam_model_mem_read: 0 clear, 1 poisoned, 2 contents unknown after a failed
// writeback reissue (compare nothing)
import "DPI-C" function void lam_model_mem_write(input bit [34:0] line, input bit [511:0] data,
                                                 input int poison);
import "DPI-C" function void lam_model_mem_read(input bit [34:0] line, output bit [511:0] data,
                                                output int poison);

// TRACE REPLAY
// mem_err: 0 OKAY, 1 SLVERR or DECERR, 2 OKAY but the slice was contained (read taken as poisoned)
// grant: the record's grant bit, carried into the response if the model allows it
import "DPI-C" function void lam_model_op(input int host, input bit [645:0] req, input int miss,
                                          input int mem_err, input int grant, output bit [533:0] rsp);
import "DPI-C" function int lam_model_fold(input bit [34:0] line);
import "DPI-C" function int lam_model_writeback(input bit [34:0] line, input int flush);
import "DPI-C" function void lam_model_poison_wb(input bit [34:0] line);
import "DPI-C" function void lam_model_wb_error(input bit [34:0] line, input int reissue_failed);
// A FLUSH half reports ST_MEM_ERR for its host's bit of the slice's failure flag and clears it.
import "DPI-C" function int lam_model_wb_hosts(input bit [34:0] line);
import "DPI-C" function void lam_model_flag_set(input int slice, input int hosts);
import "DPI-C" function int lam_model_flag(input int slice);
import "DPI-C" function int lam_model_flush(input int host, input int slice, input bit [645:0] req,
                                            input int wb_err, input int walk_flags, output bit [533:0] rsp);

// TWO-LINE OPERATIONS
// lam_model_probe returns the half's vote from its line in bits [3:0] (0 yes, 1 line poisoned,
// 2 CAS compare failed, 3 fill error) and the line's poison after the probe in bit 4.
import "DPI-C" function int lam_model_check(input int host, input bit [645:0] req);
import "DPI-C" function int lam_model_probe(input int host, input bit [645:0] req, input int miss,
                                            input int mem_err);
import "DPI-C" function void lam_model_pair_apply(input int host, input bit [645:0] req,
                                                  output bit [533:0] rsp);
import "DPI-C" function int lam_model_element(input bit [645:0] req, output bit [511:0] data);

// STATE
import "DPI-C" function int lam_model_line_state(input bit [34:0] line, output bit [1023:0] data,
                                                 output bit [31:0] touched);
import "DPI-C" function int lam_model_fflags(input int slice);
import "DPI-C" function int lam_model_error_count();

// HOLDERS
// The recorded holders of each line, kept from the TR_OP records as they come: a granted READ_S
// adds its host, an EVICT removes it and a changing operation removes every host. A recall BI
// that ends removes its host. The marks only decide which grants the replay accepts.
import "DPI-C" function void lam_model_record(input int host, input bit [34:0] line, input int op,
                                              input int status, input int grant);
import "DPI-C" function void lam_model_bi_end(input int host, input bit [34:0] line);
import "DPI-C" function int lam_model_holders(input bit [34:0] line);
import "DPI-C" function void lam_model_mark(input int host);
import "DPI-C" function void lam_model_unmark(input int hosts);
import "DPI-C" function int lam_model_marked();
