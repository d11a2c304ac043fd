#ifndef KG_REGS_H
#define KG_REGS_H

/* unit windows */
#define KG_HOST_BASE 0x0000u
#define KG_FE_BASE(b) (0x1000u + 0x400u * (b))
#define KG_IC_BASE(b) (0x2000u + 0x400u * (b))
#define KG_RS_BASE 0x3000u
#define KG_CG_BASE 0x4000u
#define KG_ACQ_BASE 0x5000u
#define KG_CORR_BASE 0x6000u
#define KG_TRK_BASE 0x7000u
#define KG_MEAS_BASE 0x8000u

/* host window */
#define KG_ID 0x000u
#define KG_ID_VALUE 0x4B474E53u
#define KG_BUILD 0x004u
#define KG_CTRL 0x008u
#define KG_CTRL_SOFT_RST (1u << 0)
#define KG_STATUS 0x00Cu
#define KG_STATUS_SOFT_RST_BUSY (1u << 0)
#define KG_IRQ_STATUS 0x010u
#define KG_IRQ_ENABLE 0x014u

/* rings: 0 results, 1 dumps, 2 measurements */
#define KG_RING_RESULT 0u
#define KG_RING_DUMP 1u
#define KG_RING_MEAS 2u
#define KG_RING_BASE(r) (0x040u + 0x20u * (r))
#define KG_RING_ADDR 0x00u
#define KG_RING_SIZE 0x04u
#define KG_RING_WR_INDEX 0x08u
#define KG_RING_RD_INDEX 0x0Cu
#define KG_RING_CTRL 0x10u
#define KG_RING_CTRL_ENABLE (1u << 0)
#define KG_RING_CTRL_RESTART (1u << 1)
#define KG_RING_STATUS 0x14u
#define KG_RING_STATUS_STOPPED (1u << 0)
#define KG_RING_STATUS_FULL (1u << 1)
#define KG_RING_DROPS 0x18u

/* interrupt status bits */
#define KG_IRQ_RESULT (1u << 0)
#define KG_IRQ_RES_RING_ERR (1u << 1)
#define KG_IRQ_DUMP_RING_ERR (1u << 2)
#define KG_IRQ_MEAS_RING_ERR (1u << 3)
#define KG_IRQ_DUMP_DROP (1u << 4)
#define KG_IRQ_MEAS_DROP (1u << 5)
#define KG_IRQ_SOFT_RESET_DONE (1u << 6)
#define KG_IRQ_LOAD_ERR (1u << 7)
#define KG_IRQ_FE(b, e) (1u << (8u + 4u * (b) + (e)))
#define KG_IRQ_IC(b, e) (1u << (16u + 2u * (b) + (e)))
#define KG_IRQ_ACQ(e) (1u << (20u + (e)))
#define KG_IRQ_CORR(e) (1u << (24u + (e)))
#define KG_IRQ_TRK(e) (1u << (28u + (e)))
#define KG_IRQ_MEAS(e) (1u << (30u + (e)))

/* records */
#define KG_REC_BYTES 64u
#define KG_REC_TYPE_RESULT 1u
#define KG_REC_TYPE_DUMP 2u
#define KG_REC_TYPE_MEAS 3u

#define KG_RES_DONE 0u
#define KG_RES_REJECT_REUSE 1u
#define KG_RES_ABORT_BAND 2u
#define KG_RES_FLUSHED 3u
#define KG_RES_LOAD_ERROR 4u
#define KG_RES_BAD_JOB 5u
#define KG_RES_ABORT_NO_SAMPLES 6u

#define KG_HO_NONE 0u
#define KG_HO_ACCEPTED 1u
#define KG_HO_REFUSED_BUSY 2u
#define KG_HO_REFUSED_TIMELINE 3u
#define KG_HO_REFUSED_GENERATION 4u
#define KG_HO_NOT_DETECTED 5u

#define KG_LATCH_OK 0u
#define KG_LATCH_STOPPED 1u
#define KG_LATCH_BAND_RESET 2u
#define KG_LATCH_DEADLINE 3u
#define KG_LATCH_BAND_DEAD 4u

/* job descriptor */
#define KG_JOB_WORDS 8u
#define KG_JOB_SRC_CAPTURE 0u
#define KG_JOB_SRC_REUSE 1u
#define KG_JOB_SRC_LOAD 2u

/* code descriptors */
#define KG_CODE_DESCS 64u
#define KG_DESC_WORDS 8u
#define KG_CG_DESC(n) (0x000u + 0x20u * (n))
#define KG_CG_CODEMEM(w) (0x800u + 4u * (w))

/* front-end registers */

/* canceller registers */

/* resampler registers */

/* code generator registers */

/* acquisition registers */

/* correlator registers */

/* tracking registers */

/* measurement registers */

#endif
