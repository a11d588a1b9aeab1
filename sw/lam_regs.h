#ifndef LAM_REGS_H
#define LAM_REGS_H

/* REGISTER OFFSETS */
#define LAM_REG_ID             0x0000u
#define LAM_REG_BUILD          0x0004u
#define LAM_REG_STATUS         0x0008u
#define LAM_REG_IRQ_STATUS     0x0010u
#define LAM_REG_IRQ_ENABLE     0x0014u
#define LAM_REG_FFLAGS0        0x0018u
#define LAM_REG_FFLAGS1        0x001Cu
#define LAM_REG_FFLAGS(s)      (LAM_REG_FFLAGS0 + 4u * (s))
#define LAM_REG_BI_TIMEOUT     0x0020u
#define LAM_REG_BI_UNRESP      0x0024u
#define LAM_REG_ERR_LOG        0x0100u
#define LAM_REG_COUNTERS       0x0200u
#define LAM_REG_EXTENT         0x8000u

/* ID: "LAM" in [31:8], version major in [7:4] and minor in [3:0] */
#define LAM_ID_VALUE           0x4C414D12u
#define LAM_ID_NAME(id)        ((id) >> 8)
#define LAM_ID_NAME_VALUE      0x4C414Du
#define LAM_ID_MAJOR(id)       (((id) >> 4) & 0xFu)
#define LAM_ID_MINOR(id)       ((id) & 0xFu)

/* BUILD */
#define LAM_BUILD_COMBINE      (1u << 0)
#define LAM_BUILD_HALF         (1u << 1)
#define LAM_BUILD_ECC          (1u << 2)
#define LAM_BUILD_CAS128       (1u << 3)
#define LAM_BUILD_BI           (1u << 4)
#define LAM_BUILD_PAIR         (1u << 5)
#define LAM_BUILD_LINES_SHIFT  16
#define LAM_BUILD_LINES_MASK   0xFFFF0000u

/* STATUS */
#define LAM_STATUS_CLEAR_DONE  (1u << 0)
#define LAM_STATUS_CONTAINED(s) (1u << (8 + (s)))

/* ERROR CLASSES, ONE BIT EACH IN IRQ_STATUS AND IRQ_ENABLE */
#define LAM_ERR_DECODE         0u
#define LAM_ERR_ACCESS         1u
#define LAM_ERR_REQUEST        2u
#define LAM_ERR_MEM_READ       3u
#define LAM_ERR_MEM_WRITE      4u
#define LAM_ERR_WRITEBACK      5u
#define LAM_ERR_ECC_CORR       6u
#define LAM_ERR_ECC_UNCORR     7u
#define LAM_ERR_BI_TIMEOUT     8u
#define LAM_ERR_BI_STRAY       9u
#define LAM_NUM_ERR_CLASSES    10u
#define LAM_IRQ_MASK           0x3FFu

/* ERROR LOG, 16 BYTES A CLASS */
#define LAM_REG_ERR_VALID(c)   (LAM_REG_ERR_LOG + 16u * (c) + 0x0u)
#define LAM_REG_ERR_HOST(c)    (LAM_REG_ERR_LOG + 16u * (c) + 0x4u)
#define LAM_REG_ERR_ADDR_LO(c) (LAM_REG_ERR_LOG + 16u * (c) + 0x8u)
#define LAM_REG_ERR_ADDR_HI(c) (LAM_REG_ERR_LOG + 16u * (c) + 0xCu)
#define LAM_ERR_VALID          (1u << 0)   /* write 1 to clear the record */
#define LAM_ERR_HOST_MASK      0x7u
#define LAM_ERR_ADDR_HI_MASK   0xFFFFFu

/* BACK-INVALIDATION, BOTH 0 WITHOUT LAM_BUILD_BI */
#define LAM_BI_TIMEOUT_MASK    0xFFFFu     /* cycles; 0 acts as 1 */
#define LAM_BI_TIMEOUT_RESET   1024u
#define LAM_BI_UNRESP_MASK     0xFFu       /* one bit a host, write 1 to clear */

/* FP FLAGS, IN FFLAGS0/1 */
#define LAM_FFLAG_NX           (1u << 0)
#define LAM_FFLAG_UF           (1u << 1)
#define LAM_FFLAG_OF           (1u << 2)
#define LAM_FFLAG_DZ           (1u << 3)
#define LAM_FFLAG_NV           (1u << 4)
#define LAM_FFLAG_MASK         0x1Fu

/* EVENT COUNTERS, 0x80 BYTES A SLICE */
#define LAM_CNT_REQUEST        0u
#define LAM_CNT_DECODE_ERR     1u
#define LAM_CNT_ACCESS_ERR     2u
#define LAM_CNT_REQUEST_ERR    3u
#define LAM_CNT_HIT            4u
#define LAM_CNT_MISS           5u
#define LAM_CNT_EVICTION       6u
#define LAM_CNT_WRITEBACK      7u
#define LAM_CNT_FOLD           8u
#define LAM_CNT_LOCK_FULL      9u
#define LAM_CNT_SET_HOLD       10u
#define LAM_CNT_ECC_CORR       11u
#define LAM_CNT_ECC_UNCORR     12u
#define LAM_CNT_MEM_READ_ERR   13u
#define LAM_CNT_MEM_WRITE_ERR  14u
#define LAM_CNT_WRITEBACK_ERR  15u
#define LAM_CNT_CONTAINED      16u
#define LAM_CNT_BI_SENT        17u
#define LAM_CNT_BI_TIMEOUT     18u
#define LAM_CNT_BI_STRAY       19u
#define LAM_CNT_RECALL         20u
#define LAM_CNT_GRANT_REFUSED  21u
#define LAM_CNT_PAIR_ADMITTED  22u         /* 22 to 25 read 0 without LAM_BUILD_PAIR */
#define LAM_CNT_PAIR_APPLIED   23u
#define LAM_CNT_PAIR_FAILED    24u
#define LAM_CNT_PAIR_RETRY     25u
#define LAM_NUM_COUNTERS       26u
#define LAM_COUNTER_STRIDE     0x80u
#define LAM_REG_COUNTER(s, i)  (LAM_REG_COUNTERS + LAM_COUNTER_STRIDE * (s) + 4u * (i))

/* RESPONSE STATUS */
#define LAM_ST_OK              0u
#define LAM_ST_DECODE_ERR      1u
#define LAM_ST_ACCESS_ERR      2u
#define LAM_ST_REQUEST_ERR     3u
#define LAM_ST_MEM_ERR         4u
#define LAM_ST_RETRY           5u          /* pair half: send the pair again */
#define LAM_ST_NOT_APPLIED     6u          /* pair half: the other half failed */

/* TRACE RECORD KINDS */
#define LAM_TR_OP              0u
#define LAM_TR_FOLD            1u
#define LAM_TR_WRITEBACK       2u
#define LAM_TR_FLUSH           3u
#define LAM_TR_POISON_WB       4u
#define LAM_TR_PROBE           5u

/* EXTENT WINDOW, ONE WORD AN EXTENT */
#define LAM_NUM_EXTENTS        8192u
#define LAM_EXTENT_SHIFT       28          /* 256 MB extents */
#define LAM_REG_EXTENT_E(e)    (LAM_REG_EXTENT + 4u * (e))
#define LAM_EXTENT_HOSTS_MASK  0xFFu
#define LAM_EXTENT_ATOMICS_EN  (1u << 8)

#endif
