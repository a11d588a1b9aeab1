#ifndef LAM_MODEL_H
#define LAM_MODEL_H

#include <stdint.h>

#ifdef LAM_MODEL_STANDALONE
typedef uint32_t svBitVecVal;
#else
#include "svdpi.h"
#endif

/* FP FORMATS AND FLAGS */
enum { LAM_FMT_F16, LAM_FMT_BF16, LAM_FMT_F32, LAM_FMT_F64 };

#define LAM_FLAG_NX 0x01u
#define LAM_FLAG_UF 0x02u
#define LAM_FLAG_OF 0x04u
#define LAM_FLAG_DZ 0x08u
#define LAM_FLAG_NV 0x10u

uint64_t lam_fp_add(int fmt, uint64_t a, uint64_t b, unsigned *flags);
uint64_t lam_fp_convert(int from, int to, uint64_t bits, unsigned *flags);
uint64_t lam_fp_minmax(int fmt, uint64_t a, uint64_t b, int is_max, unsigned *flags);

/* DPI API */
/* Lines never written through lam_model_mem_write hold zeros with poison clear. mem_err of
   lam_model_op: 0 OKAY, 1 SLVERR or DECERR, 2 OKAY while the slice is contained. grant is the
   record's grant bit, which the response then carries if the model allows it. */
void lam_model_reset(int combine, int half, int ecc, int cas128);
void lam_model_set_bi(int enabled);
void lam_model_set_extent(int extent, int host_mask, int atomics_en);
void lam_model_mem_write(const svBitVecVal *line, const svBitVecVal *data, int poison);
void lam_model_mem_read(const svBitVecVal *line, svBitVecVal *data, int *poison);
void lam_model_op(int host, const svBitVecVal *req, int miss, int mem_err, int grant,
                  svBitVecVal *rsp);
int lam_model_fold(const svBitVecVal *line);
int lam_model_writeback(const svBitVecVal *line, int flush);
void lam_model_poison_wb(const svBitVecVal *line);
void lam_model_wb_error(const svBitVecVal *line, int reissue_failed);
int lam_model_wb_hosts(const svBitVecVal *line);
void lam_model_flag_set(int slice, int hosts);
int lam_model_flag(int slice);
int lam_model_flush(int host, int slice, const svBitVecVal *req, int wb_err, int walk_flags,
                    svBitVecVal *rsp);
int lam_model_line_state(const svBitVecVal *line, svBitVecVal *data, svBitVecVal *touched);
int lam_model_fflags(int slice);
int lam_model_error_count(void);

/* TWO-LINE OPERATIONS */
/* lam_model_probe returns a vote, with LAM_VOTE_POISONED set if the line is
   poisoned after the probe. */
enum { LAM_VOTE_YES, LAM_VOTE_POISON, LAM_VOTE_COMPARE, LAM_VOTE_MEM_ERR };
#define LAM_VOTE_POISONED 0x10
int lam_model_check(int host, const svBitVecVal *req);
int lam_model_probe(int host, const svBitVecVal *req, int miss, int mem_err);
void lam_model_pair_apply(int host, const svBitVecVal *req, svBitVecVal *rsp);
int lam_model_element(const svBitVecVal *req, svBitVecVal *data);

/* HOLDERS */
void lam_model_record(int host, const svBitVecVal *line, int op, int status, int grant);
void lam_model_bi_end(int host, const svBitVecVal *line);
int lam_model_holders(const svBitVecVal *line);
void lam_model_mark(int host);
void lam_model_unmark(int hosts);
int lam_model_marked(void);

#endif
