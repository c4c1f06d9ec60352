/* Register map of nd_fabric_debug as software sees it. */
#ifndef ND_FABRIC_DEBUG_REGS_H
#define ND_FABRIC_DEBUG_REGS_H

#include <stdint.h>

/* Blocks */
#define ND_REGION_GLOBAL            0x0000u
#define ND_REGION_RC                0x0100u
#define ND_REGION_FUNNEL            0x0200u
#define ND_REGION_SINK              0x0400u
#define ND_REGION_SEQ               0x0500u
#define ND_PORT_BASE(p)             (0x1000u + 0x200u * (uint32_t)(p))

/* Global control */
#define ND_ID                       0x0000u
#define ND_PARAMS                   0x0004u
#define ND_DBG_CTRL                 0x0008u
#define ND_DBG_STATUS               0x000Cu
#define ND_COMMIT                   0x0010u
#define ND_COMMIT_PENDING           0x0014u
#define ND_ID_VALUE                 0x4E440100u

#define ND_DBG_CTRL_DBG_EN          (1u << 0)
#define ND_DBG_CTRL_SEC_EN          (1u << 1)
#define ND_DBG_CTRL_FN_RST_REQ      (1u << 2)

#define ND_DBG_STATUS_DBGEN         (1u << 0)
#define ND_DBG_STATUS_SPIDEN        (1u << 1)
#define ND_DBG_STATUS_DBG_ON        (1u << 2)
#define ND_DBG_STATUS_SEC_ON        (1u << 3)
#define ND_DBG_STATUS_FN_RST        (1u << 4)

/* Run control and time */
#define ND_RC_CMD                   0x0100u
#define ND_RC_PORT_EN               0x0104u
#define ND_RC_STEP_MASK             0x0108u
#define ND_RC_SRC_EN                0x010Cu
#define ND_RC_HALT_CTRL             0x0110u
#define ND_RC_STATUS                0x0114u
#define ND_RC_STOP_SRC              0x0118u
#define ND_RC_STOP_TIME_LO          0x011Cu
#define ND_RC_STOP_TIME_HI          0x0120u
#define ND_RC_STOPPED               0x0124u
#define ND_RC_SETTLED               0x0128u
#define ND_RC_STEP_PENDING          0x012Cu
#define ND_RC_IRQ_STATUS            0x0130u
#define ND_RC_IRQ_EN                0x0134u
#define ND_TIME_LO                  0x0138u
#define ND_TIME_HI                  0x013Cu
#define ND_RC_QUIESCENT             0x0140u

#define ND_RC_CMD_STOP              (1u << 0)
#define ND_RC_CMD_CONTINUE          (1u << 1)
#define ND_RC_CMD_STEP              (1u << 2)

#define ND_RC_SRC_PORTS             (1u << 0)
#define ND_RC_SRC_HALT(c)           (1u << (1 + (c)))
#define ND_RC_SRC_PIN               (1u << 5)

#define ND_RC_STATUS_STOPPED        (1u << 0)
#define ND_RC_STATUS_ALL_STOPPED    (1u << 1)
#define ND_RC_STATUS_ALL_SETTLED    (1u << 2)
#define ND_RC_STATUS_IRQ            (1u << 3)
#define ND_RC_STATUS_TRACE_TRIG     (1u << 4)

#define ND_RC_HALT_ON_STOP(c)       (1u << (c))
#define ND_RC_HALT_ON_TRIG(c)       (1u << (8 + (c)))

#define ND_RC_IRQ_TRIGGER           (1u << 0)
#define ND_RC_IRQ_STOP              (1u << 1)
#define ND_RC_IRQ_SEQ_DONE          (1u << 2)

#define ND_RC_STOP_SRC_PORT(p)      (1u << (p))
#define ND_RC_STOP_SRC_HALT(c)      (1u << (16 + (c)))
#define ND_RC_STOP_SRC_PIN          (1u << 20)
#define ND_RC_STOP_SRC_CMD          (1u << 21)
#define ND_RC_STOP_SRC_SEQ          (1u << 22)

/* Trigger sequencer */
#define ND_SEQ_CTRL                 0x0500u
#define ND_SEQ_STATUS               0x0504u
#define ND_SEQ_DONE_TIME_LO         0x0508u
#define ND_SEQ_DONE_TIME_HI         0x050Cu
#define ND_SEQ_STAGES               4u
#define ND_SEQ_STAGE_BASE(s)        (0x0540u + 0x20u * (uint32_t)(s))
#define ND_SEQ_MASK_LO(s)           (ND_SEQ_STAGE_BASE(s) + 0x00u)
#define ND_SEQ_MASK_HI(s)           (ND_SEQ_STAGE_BASE(s) + 0x04u)
#define ND_SEQ_MASK_EXT(s)          (ND_SEQ_STAGE_BASE(s) + 0x08u)
#define ND_SEQ_COUNT(s)             (ND_SEQ_STAGE_BASE(s) + 0x0Cu)
#define ND_SEQ_TIMEOUT(s)           (ND_SEQ_STAGE_BASE(s) + 0x10u)
#define ND_SEQ_ACTION(s)            (ND_SEQ_STAGE_BASE(s) + 0x14u)

#define ND_SEQ_CTRL_EN              (1u << 0)
#define ND_SEQ_CTRL_ARM             (1u << 1)
#define ND_SEQ_CTRL_LAST(s)         (((uint32_t)(s) & 3u) << 8)
#define ND_SEQ_STATUS_STAGE(v)      ((uint32_t)(v) & 3u)
#define ND_SEQ_STATUS_DONE          (1u << 4)
#define ND_SEQ_STATUS_COUNT(v)      (((uint32_t)(v) >> 16) & 0xFFFFu)
#define ND_SEQ_ACTION_RESTART       (1u << 8)

/* Event lines: filter f of port p is line 4p+f (MASK_LO holds lines 31:0,
   MASK_HI lines 63:32), MASK_EXT holds the halt inputs and the pin. */
#define ND_SEQ_LINE(p, f)           (4u * (uint32_t)(p) + (uint32_t)(f))
#define ND_SEQ_EXT_HALT(c)          (1u << (c))
#define ND_SEQ_EXT_PIN              (1u << 4)

/* Trace funnel */
#define ND_FN_WEIGHT(k)             (0x0200u + 4u * (uint32_t)(k))
#define ND_FN_CTRL                  0x0210u
#define ND_FN_LOSS(p)               (0x0240u + 4u * (uint32_t)(p))
#define ND_FN_RECORDS(p)            (0x0280u + 4u * (uint32_t)(p))
#define ND_FN_SEC_DROP(p)           (0x02C0u + 4u * (uint32_t)(p))

/* Trace sink */
#define ND_SNK_CTRL                 0x0400u
#define ND_SNK_STATUS               0x0404u
#define ND_SNK_POST_TRIG            0x0408u
#define ND_SNK_WRPTR                0x040Cu
#define ND_SNK_RING_BASE            0x0410u
#define ND_SNK_RING_SIZE            0x0414u
#define ND_SNK_RING_RDPTR           0x0418u
#define ND_SNK_SHARE                0x041Cu
#define ND_SNK_ERR_ADDR             0x0420u
#define ND_SNK_BUF_ADDR             0x0424u
#define ND_SNK_BUF_DATA_LO          0x0428u
#define ND_SNK_BUF_DATA_HI          0x042Cu
#define ND_SNK_WORDS                0x0430u
#define ND_SNK_PORT_WIDTH           0x0434u
#define ND_SNK_PORT_HELD            0x0438u
#define ND_SNK_PORT_LOST            0x043Cu

#define ND_SNK_CTRL_ENABLE          (1u << 0)
#define ND_SNK_CTRL_MODE_MEMORY     (1u << 1)
#define ND_SNK_CTRL_STOP            (1u << 2)
#define ND_SNK_CTRL_CLEAR           (1u << 3)
#define ND_SNK_CTRL_FLUSH           (1u << 4)
#define ND_SNK_CTRL_MODE_STREAM     (1u << 5)

/* SNK_PORT_WIDTH: active data pins 1 << value */
#define ND_SNK_PORT_WIDTH_1         0u
#define ND_SNK_PORT_WIDTH_2         1u
#define ND_SNK_PORT_WIDTH_4         2u
#define ND_SNK_PORT_WIDTH_8         3u
#define ND_SNK_PORT_WIDTH_16        4u

#define ND_SNK_STATUS_FULL          (1u << 0)
#define ND_SNK_STATUS_TRIGGERED     (1u << 1)
#define ND_SNK_STATUS_FROZEN        (1u << 2)
#define ND_SNK_STATUS_ERROR         (1u << 3)
#define ND_SNK_STATUS_WRAPPED       (1u << 4)
#define ND_SNK_STATUS_SECURE        (1u << 5)
#define ND_SNK_STATUS_LOCKED        (1u << 6)
#define ND_SNK_STATUS_IDLE          (1u << 7)

/* TAP */
#define ND_TAP_IR_LENGTH            4u
#define ND_TAP_IR_IDCODE            0x1u
#define ND_TAP_IR_DBG_ACCESS        0x8u
#define ND_TAP_IR_BYPASS            0xFu
#define ND_TAP_IDCODE               0x14E44001u
#define ND_TAP_DR_LENGTH            50u
#define ND_TAP_RTI_CYCLES           5u

/* Port registers, offsets from ND_PORT_BASE(p) */
#define ND_PORT_RC                  0x0000u
#define ND_PORT_STATUS              0x0004u
#define ND_PORT_TRACE               0x0008u
#define ND_PORT_HIST                0x000Cu
#define ND_PORT_UNTRACKED           0x0010u

/* Network interface read-out, offsets from ND_PORT_BASE(p). Answered only
   while the port is stopped and debug is enabled, refused with an error
   otherwise. Writing ND_NI_INDEX takes a capture. */
#define ND_NI_INDEX                 0x0014u
#define ND_NI_CHANGE                0x0018u
#define ND_NI_CAP_CHANGE            0x001Cu
#define ND_NI_ENT_CTRL              0x0020u
#define ND_NI_ENT_ADDR              0x0024u
#define ND_NI_ENT_ISSUE_LO          0x0028u
#define ND_NI_ENT_ISSUE_HI          0x002Cu
#define ND_NI_ENT_LINKS             0x0030u
#define ND_NI_SUM_OPEN              0x0034u
#define ND_NI_SUM_UNTR              0x0038u
#define ND_NI_SUM_HEADS             0x003Cu
#define ND_NI_AW_CTRL               0x0064u
#define ND_NI_AW_ADDR               0x0068u
#define ND_NI_AR_CTRL               0x0094u
#define ND_NI_AR_ADDR               0x0098u
#define ND_NI_W_CTRL                0x00C4u
#define ND_NI_W_DATA_LO             0x00C8u
#define ND_NI_W_DATA_HI             0x00CCu

#define ND_NI_INDEX_VALUE(entry, id) (((uint32_t)(entry) & 0x3Fu) | (((uint32_t)(id) & 0x3Fu) << 8))
#define ND_NI_VALID                 (1u << 0)
#define ND_NI_WAIT                  (1u << 1)
#define ND_NI_WRITE                 (1u << 1)
#define ND_NI_OLD                   (1u << 2)
#define ND_NI_DATA_DONE             (1u << 3)
#define ND_NI_W_LAST                (1u << 2)
#define ND_NI_W_NONSECURE           (1u << 3)
#define ND_NI_W_STRB(v)             (((v) >> 8) & 0xFFu)
#define ND_NI_PROT(v)               (((v) >> 4) & 0x7u)
#define ND_NI_BURST(v)              (((v) >> 8) & 0x3u)
#define ND_NI_SIZE(v)               (((v) >> 12) & 0x7u)
#define ND_NI_ID(v)                 (((v) >> 16) & 0x3Fu)
#define ND_NI_LEN(v)                (((v) >> 24) & 0xFFu)
#define ND_NI_BEATS(v)              ((v) & 0xFFu)
#define ND_NI_NEXT_ID(v)            (((v) >> 8) & 0x3Fu)
#define ND_NI_NEXT_ID_VALID         (1u << 15)
#define ND_NI_NEXT_W(v)             (((v) >> 16) & 0x3Fu)
#define ND_NI_NEXT_W_VALID          (1u << 23)
#define ND_NI_READS(v)              ((v) & 0x3Fu)
#define ND_NI_WRITES(v)             (((v) >> 8) & 0x3Fu)
#define ND_NI_EARLY_BEATS(v)        (((v) >> 16) & 0x1FFu)
#define ND_NI_UNTRACKED_OPEN(v)     ((v) & 0xFFFu)
#define ND_NI_RD_HEAD(v)            ((v) & 0x3Fu)
#define ND_NI_RD_BUSY               (1u << 7)
#define ND_NI_WR_HEAD(v)            (((v) >> 8) & 0x3Fu)
#define ND_NI_WR_BUSY               (1u << 15)
#define ND_NI_W_HEAD(v)             (((v) >> 16) & 0x3Fu)
#define ND_NI_W_BUSY                (1u << 23)

#define ND_GRAN_BEAT                0u
#define ND_GRAN_BURST               1u
#define ND_GRAN_TXN                 2u

#define ND_PORT_STATUS_STOPPED      (1u << 0)
#define ND_PORT_STATUS_SETTLED      (1u << 1)
#define ND_PORT_STATUS_QUIESCENT    (1u << 2)
#define ND_PORT_STATUS_STEP_PENDING (1u << 3)
#define ND_PORT_STATUS_AW_PENDING   (1u << 4)
#define ND_PORT_STATUS_W_PENDING    (1u << 5)
#define ND_PORT_STATUS_AR_PENDING   (1u << 6)
#define ND_PORT_STATUS_BURST_OPEN   (1u << 7)
#define ND_PORT_STATUS_WRITES       (1u << 8)
#define ND_PORT_STATUS_READS        (1u << 9)
#define ND_PORT_STATUS_COMMIT       (1u << 12)
#define ND_PORT_STATUS_MON_IDLE     (1u << 13)
#define ND_PORT_STATUS_EV_IDLE      (1u << 14)
#define ND_PORT_STATUS_ENC_IDLE     (1u << 15)

#define ND_PORT_TRACE_EN(f)         (1u << (f))
#define ND_PORT_TRACE_DATA          (1u << 4)
#define ND_PORT_TRACE_STAT_EN       (1u << 5)
#define ND_PORT_TRACE_STAT_SEL(f)   ((uint32_t)(f) << 6)

/* Filters, offsets from ND_PORT_BASE(p) */
#define ND_FLT(f)                   (0x0040u + 0x30u * (uint32_t)(f))
#define ND_FLT_CTRL(f)              (ND_FLT(f) + 0x00u)
#define ND_FLT_ADDR_LO(f)           (ND_FLT(f) + 0x04u)
#define ND_FLT_ADDR_HI(f)           (ND_FLT(f) + 0x08u)
#define ND_FLT_DATA_LO(f)           (ND_FLT(f) + 0x0Cu)
#define ND_FLT_DATA_HI(f)           (ND_FLT(f) + 0x10u)
#define ND_FLT_MASK_LO(f)           (ND_FLT(f) + 0x14u)
#define ND_FLT_MASK_HI(f)           (ND_FLT(f) + 0x18u)
#define ND_FLT_THRESH(f)            (ND_FLT(f) + 0x1Cu)
#define ND_FLT_ACTION(f)            (ND_FLT(f) + 0x20u)

#define ND_FLT_CTRL_EN              (1u << 0)
#define ND_FLT_CTRL_ADDR_EN         (1u << 1)
#define ND_FLT_CTRL_DATA_EN         (1u << 2)
#define ND_FLT_CTRL_ID_EN           (1u << 3)
#define ND_FLT_CTRL_DIR_EN          (1u << 4)
#define ND_FLT_CTRL_PROT_EN         (1u << 5)
#define ND_FLT_CTRL_DIR_WRITE       (1u << 6)
#define ND_FLT_CTRL_PROT_VAL(v)     (((uint32_t)(v) & 7u) << 8)
#define ND_FLT_CTRL_PROT_MASK(m)    (((uint32_t)(m) & 7u) << 12)
#define ND_FLT_CTRL_ID_VAL(v)       (((uint32_t)(v) & 0x3Fu) << 16)
#define ND_FLT_CTRL_ID_MASK(m)      (((uint32_t)(m) & 0x3Fu) << 24)

#define ND_ACT_STOP                 (1u << 0)
#define ND_ACT_HALT                 (1u << 1)
#define ND_ACT_IRQ                  (1u << 2)
#define ND_ACT_TRACE                (1u << 3)

/* Event unit, offsets from ND_PORT_BASE(p) */
#define ND_EV_CTRL                  0x0100u
#define ND_EV_MATCH(f)              (0x0104u + 4u * (uint32_t)(f))
#define ND_EV_CYCLES_LO             0x0114u
#define ND_EV_CYCLES_HI             0x0118u
#define ND_EV_BUSY_LO               0x011Cu
#define ND_EV_BUSY_HI               0x0120u
#define ND_EV_RLAT_MIN              0x0124u
#define ND_EV_RLAT_MAX              0x0128u
#define ND_EV_RLAT_SUM_LO           0x012Cu
#define ND_EV_RLAT_SUM_HI           0x0130u
#define ND_EV_RLAT_COUNT            0x0134u
#define ND_EV_WLAT_MIN              0x0138u
#define ND_EV_WLAT_MAX              0x013Cu
#define ND_EV_WLAT_SUM_LO           0x0140u
#define ND_EV_WLAT_SUM_HI           0x0144u
#define ND_EV_WLAT_COUNT            0x0148u
#define ND_EV_CRC                   0x014Cu
#define ND_EV_TRIG_STATUS           0x0150u
#define ND_EV_RHIST(b)              (0x0180u + 4u * (uint32_t)(b))
#define ND_EV_WHIST(b)              (0x01C0u + 4u * (uint32_t)(b))

#define ND_EV_CTRL_SNAPSHOT         (1u << 0)
#define ND_EV_CTRL_CLEAR            (1u << 1)

/* Trace records */
#define ND_REC_PAD                  0u
#define ND_REC_COMPACT              1u
#define ND_REC_FULL                 2u
#define ND_REC_LOSS                 3u
#define ND_REC_TYPE(w)              ((unsigned)((w) & 0xFu))
#define ND_REC_PORT(w)              ((unsigned)(((w) >> 4) & 0xFu))
#define ND_REC_NWORDS(w)            ((unsigned)(((w) >> 8) & 0x3u) + 1u)
#define ND_REC_SECURE(w)            ((unsigned)(((w) >> 10) & 1u))
#define ND_REC_WRITE(w)             ((unsigned)(((w) >> 11) & 1u))
#define ND_REC_DATA(w)              ((unsigned)(((w) >> 12) & 1u))
#define ND_REC_REDACTED(w)          ((unsigned)(((w) >> 13) & 1u))
#define ND_REC_RESP(w)              ((unsigned)(((w) >> 14) & 0x3u))
#define ND_REC_LEN(w)               ((unsigned)(((w) >> 16) & 0xFFu))
#define ND_REC_SIZE(w)              ((unsigned)(((w) >> 24) & 0x7u))
#define ND_REC_BURST(w)             ((unsigned)(((w) >> 27) & 0x3u))
#define ND_REC_ID(w)                ((unsigned)(((w) >> 29) & 0x3Fu))
#define ND_REC_TAIL(w)              ((uint32_t)((w) >> 35))
#define ND_BLOCK_WORDS              64u

#endif
