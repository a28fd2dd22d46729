/* Mineola-GTD register map */
#ifndef MG_GTD_REGS_H
#define MG_GTD_REGS_H

#define MG_GTD_ID_VALUE 0x4D475444u
#define MG_GTD_VERSION_VALUE 0x00010000u

/* Offsets */
#define MG_GTD_ID 0x000u
#define MG_GTD_VERSION 0x004u
#define MG_GTD_CTRL 0x008u
#define MG_GTD_STATUS 0x00Cu
#define MG_GTD_IRQ_STATUS 0x010u
#define MG_GTD_IRQ_ENABLE 0x014u
#define MG_GTD_CUR_TICK_LO 0x018u
#define MG_GTD_CUR_TICK_HI 0x01Cu
#define MG_GTD_NOW_TICK_LO 0x020u
#define MG_GTD_NOW_TICK_HI 0x024u
#define MG_GTD_DATE 0x028u
#define MG_GTD_BUCKETS 0x02Cu
#define MG_GTD_SCRUB_INTERVAL 0x030u
#define MG_GTD_POOL 0x034u
#define MG_GTD_FAULT_INFO 0x038u
#define MG_GTD_LEVELS 0x03Cu
#define MG_GTD_CNT_EVENTS 0x040u
#define MG_GTD_CNT_REJECTED 0x044u
#define MG_GTD_CNT_STALE 0x048u
#define MG_GTD_CNT_REQUESTS 0x04Cu
#define MG_GTD_CNT_ACCEPTS 0x050u
#define MG_GTD_CNT_STALE_REJECTS 0x054u
#define MG_GTD_CNT_PROTOCOL 0x058u
#define MG_GTD_CNT_CORRECTED 0x05Cu
#define MG_GTD_CNT_UNCORRECTABLE 0x060u
#define MG_GTD_CNT_DROPPED 0x064u
#define MG_GTD_CNT_SCRUB_LISTS 0x068u
#define MG_GTD_CNT_SCRUB_MISMATCH 0x06Cu
#define MG_GTD_CNT_ERRLOG_LOST 0x070u
#define MG_GTD_SKID_HIGH_WATER 0x074u
#define MG_GTD_ERRLOG_LEVEL 0x080u
#define MG_GTD_ERRLOG_INFO 0x084u
#define MG_GTD_ERRLOG_ORDER 0x088u
#define MG_GTD_ERRLOG_INDEX 0x08Cu
#define MG_GTD_ERRLOG_POP 0x090u

/* CTRL */
#define MG_GTD_CTRL_ENABLE (1u << 0)
#define MG_GTD_CTRL_SCRUB_EN (1u << 1)
#define MG_GTD_CTRL_REBUILD_REQ (1u << 8)
#define MG_GTD_CTRL_COUNTER_CLEAR (1u << 9)

/* STATUS */
#define MG_GTD_STATUS_INIT_DONE (1u << 0)
#define MG_GTD_STATUS_ENABLED (1u << 1)
#define MG_GTD_STATUS_FAULT (1u << 2)
#define MG_GTD_STATUS_CLEARING (1u << 3)
#define MG_GTD_STATUS_REBUILD_READY (1u << 4)
#define MG_GTD_STATUS_SNAPSHOT (1u << 5)
#define MG_GTD_STATUS_CATCHING_UP (1u << 6)

/* IRQ_STATUS and IRQ_ENABLE */
#define MG_GTD_IRQ_FAULT (1u << 0)
#define MG_GTD_IRQ_ERRLOG (1u << 1)
#define MG_GTD_IRQ_ERRLOG_LOST (1u << 2)
#define MG_GTD_IRQ_CORRECTED (1u << 3)
#define MG_GTD_IRQ_REBUILD_READY (1u << 4)
#define MG_GTD_IRQ_PROTOCOL (1u << 5)
#define MG_GTD_IRQ_SCRUB_MISMATCH (1u << 6)

/* LEVELS */
#define MG_GTD_LEVELS_WINDOW(v) ((v) & 0x3Fu)
#define MG_GTD_LEVELS_DUE(v) (((v) >> 8) & 0xFFu)
#define MG_GTD_LEVELS_SKID(v) (((v) >> 16) & 0x1Fu)

/* ERRLOG_INFO */
#define MG_GTD_ERRLOG_VALID (1u << 31)
#define MG_GTD_ERRLOG_CODE(v) (((v) >> 24) & 0x1Fu)
#define MG_GTD_ERRLOG_OPCODE(v) (((v) >> 16) & 0xFu)
#define MG_GTD_ERRLOG_CLASS(v) (((v) >> 12) & 0x3u)
#define MG_GTD_ERRLOG_SESSION(v) (((v) >> 8) & 0x7u)
#define MG_GTD_ERRLOG_GEN(v) ((v) & 0xFFu)
#define MG_GTD_ERRLOG_DATE(v) (((v) >> 16) & 0xFFFFu)
#define MG_GTD_ERRLOG_HANDLE(v) ((v) & 0xFFFFu)

/* Error codes */
#define MG_GTD_ERR_FRAMING 1u
#define MG_GTD_ERR_OPCODE 2u
#define MG_GTD_ERR_NOT_ENABLED 3u
#define MG_GTD_ERR_ELAPSED 4u
#define MG_GTD_ERR_PAST_HORIZON 5u
#define MG_GTD_ERR_HANDLE_LIVE 6u
#define MG_GTD_ERR_HANDLE_RANGE 7u
#define MG_GTD_ERR_CLASS 8u
#define MG_GTD_ERR_SESSION_CLOSED 9u
#define MG_GTD_ERR_DATE_RANGE 10u
#define MG_GTD_ERR_CLOSE_CLOSED 11u
#define MG_GTD_ERR_ROLL_DATE 12u
#define MG_GTD_ERR_ROLL_OPEN 13u
#define MG_GTD_ERR_ROLL_POOL 14u
#define MG_GTD_ERR_SNAP_MISPLACED 15u
#define MG_GTD_ERR_RECOVERING 16u

/* Event opcodes and classes */
#define MG_GTD_OPC_INSERT 1u
#define MG_GTD_OPC_CANCEL 2u
#define MG_GTD_OPC_FILL 3u
#define MG_GTD_OPC_AMEND 4u
#define MG_GTD_OPC_CLOSE 5u
#define MG_GTD_OPC_ROLL 6u
#define MG_GTD_OPC_SNAP_BEGIN 7u
#define MG_GTD_OPC_SNAP_ORDER 8u
#define MG_GTD_OPC_SNAP_END 9u
#define MG_GTD_CLASS_TIME 0u
#define MG_GTD_CLASS_DAY 1u
#define MG_GTD_CLASS_GTD 2u

/* Event beat 0 fields */
#define MG_GTD_EVT_OPCODE_LSB 0
#define MG_GTD_EVT_CLASS_LSB 4
#define MG_GTD_EVT_HANDLE_LSB 8
#define MG_GTD_EVT_GEN_LSB 24
#define MG_GTD_EVT_SESSION_LSB 32
#define MG_GTD_EVT_DATE_LSB 40

/* Expiry request and reply fields */
#define MG_GTD_REQ_TAG(v) ((unsigned)((v) & 0x1Fu))
#define MG_GTD_REQ_CLASS(v) ((unsigned)(((v) >> 5) & 0x3u))
#define MG_GTD_REQ_OVERDUE(v) ((unsigned)(((v) >> 7) & 0x1u))
#define MG_GTD_REQ_HANDLE(v) ((unsigned)(((v) >> 8) & 0xFFFFu))
#define MG_GTD_REQ_GEN(v) ((unsigned)(((v) >> 24) & 0xFFu))
#define MG_GTD_REQ_KEY(v) ((unsigned)(((v) >> 32) & 0xFFFFFFFFu))
#define MG_GTD_RSP_ACCEPT (1u << 5)
#define MG_GTD_RSP_HANDLE_LSB 8
#define MG_GTD_RSP_GEN_LSB 24

#endif
