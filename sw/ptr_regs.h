/* Barometer-PTR register map, AXI4-Lite byte offsets and fields */
#ifndef PTR_REGS_H
#define PTR_REGS_H

/* Identification and sizes */
#define PTR_ID                         0x000u
#define PTR_ID_VALUE                   0x50545231u /* "PTR1" */
#define PTR_BUILD                      0x004u
#define PTR_BUILD_LANES_SHIFT          0
#define PTR_BUILD_LANES_MASK           0x000000ffu
#define PTR_BUILD_SESSIONS_SHIFT       8
#define PTR_BUILD_SESSIONS_MASK        0x0000ff00u
#define PTR_BUILD_STREAM_BITS_SHIFT    16
#define PTR_BUILD_STREAM_BITS_MASK     0xffff0000u
#define PTR_SIZE0                      0x008u
#define PTR_SIZE0_ACCOUNTS_SHIFT       0
#define PTR_SIZE0_ACCOUNTS_MASK        0x0000ffffu
#define PTR_SIZE0_INSTRUMENTS_SHIFT    16
#define PTR_SIZE0_INSTRUMENTS_MASK     0xffff0000u
#define PTR_SIZE1                      0x00cu /* quote slots */

/* Status */
#define PTR_STATUS                     0x010u
#define PTR_STATUS_INIT_DONE           0x00000001u
#define PTR_STATUS_KILL_ACTIVE         0x00000002u
#define PTR_STATUS_KILL_PIN            0x00000004u
#define PTR_STATUS_QUEUE_LEVEL_SHIFT   8
#define PTR_STATUS_QUEUE_LEVEL_MASK    0x00000f00u
#define PTR_STATUS_QUEUE_FULL          0x00001000u

/* Control and sessions */
#define PTR_CONTROL                    0x014u
#define PTR_CONTROL_REJECT_LOCKED      0x00000001u
#define PTR_SESSION_ENABLE             0x018u /* one bit per session */
#define PTR_SEQ_RESYNC                 0x01cu /* one bit per session, write only */

/* Kill and watchdog */
#define PTR_KILL                       0x020u /* write only */
#define PTR_KILL_SET                   0x00000001u
#define PTR_KILL_SCOPE_SHIFT           1
#define PTR_KILL_SCOPE_MASK            0x00000006u
#define PTR_KILL_SCOPE_ALL             0u
#define PTR_KILL_SCOPE_SESSION         1u
#define PTR_KILL_SCOPE_ACCOUNT         2u
#define PTR_KILL_SESSION_SHIFT         8
#define PTR_KILL_SESSION_MASK          0x0000ff00u
#define PTR_KILL_ACCOUNT_SHIFT         16
#define PTR_KILL_ACCOUNT_MASK          0xffff0000u
#define PTR_KILL_STATE                 0x024u
#define PTR_KILL_STATE_ALL             0x00000001u
#define PTR_KILL_STATE_BY_PIN          0x00000002u
#define PTR_KILL_STATE_BY_WATCHDOG     0x00000004u
#define PTR_KILL_STATE_SESSIONS_SHIFT  8
#define PTR_KILL_STATE_SESSIONS_MASK   0x0000ff00u
#define PTR_WATCHDOG_PERIOD            0x028u /* clock cycles, 0 turns it off */
#define PTR_HEARTBEAT                  0x02cu /* write only */
#define PTR_KILL_QUERY                 0x030u
#define PTR_KILL_QUERY_ACCOUNT_MASK    0x0000ffffu
#define PTR_KILL_QUERY_RESULT          0x034u
#define PTR_KILL_QUERY_RESULT_KILLED   0x00000001u

/* Tick classes, n from 0 to 3 */
#define PTR_TICK_CLASS_COUNT           4
#define PTR_TICK_THRESHOLD(n)          (0x040u + 8u * (n))
#define PTR_TICK_SHIFT(n)              (0x044u + 8u * (n))
#define PTR_TICK_SHIFT_LOW_SHIFT       0
#define PTR_TICK_SHIFT_LOW_MASK        0x0000001fu
#define PTR_TICK_SHIFT_HIGH_SHIFT      8
#define PTR_TICK_SHIFT_HIGH_MASK       0x00001f00u

/* Staged updates, n from 0 to 7 */
#define PTR_STAGE_INDEX                0x080u
#define PTR_STAGE_INDEX_MASK           0x0000ffffu
#define PTR_STAGE_DATA_COUNT           8
#define PTR_STAGE_DATA(n)              (0x084u + 4u * (n))
#define PTR_COMMIT                     0x0a4u /* write only */
#define PTR_COMMIT_KIND_MASK           0x00000007u
#define PTR_UPDATES_APPLIED            0x0a8u
#define PTR_UPDATE_QUEUE_DEPTH         8

#define PTR_UPDATE_INSTRUMENT          1u
#define PTR_UPDATE_ACCOUNT             2u
#define PTR_UPDATE_THROTTLE            3u
#define PTR_UPDATE_MD_MAX_AGE          4u
#define PTR_UPDATE_MD_CLEAR            5u /* index and data ignored */

/* Instrument update, index is the instrument id */
#define PTR_INSTR_WORD_REF_PRICE       0 /* signed */
#define PTR_INSTR_WORD_BAND            1
#define PTR_INSTR_WORD_SIZE            2
#define PTR_INSTR_MULTIPLIER_SHIFT     0
#define PTR_INSTR_MULTIPLIER_MASK      0x0000ffffu
#define PTR_INSTR_MAX_QTY_SHIFT        16
#define PTR_INSTR_MAX_QTY_MASK         0xffff0000u
#define PTR_INSTR_WORD_NOTIONAL_LOW    3
#define PTR_INSTR_WORD_NOTIONAL_HIGH   4
#define PTR_INSTR_WORD_FLAGS           5
#define PTR_INSTR_TICK_CLASS_SHIFT     0
#define PTR_INSTR_TICK_CLASS_MASK      0x00000003u
#define PTR_INSTR_RESTRICTED           0x00000100u
#define PTR_INSTR_CONFIGURED           0x00010000u
#define PTR_INSTR_MD_COLLAR            0x01000000u /* collar from the market-data price */

/* Account update, index is the account id */
#define PTR_ACCT_WORD_GROSS_LOW        0
#define PTR_ACCT_WORD_GROSS_HIGH       1
#define PTR_ACCT_WORD_LONG_LIMIT       2
#define PTR_ACCT_WORD_SHORT_LIMIT      3
#define PTR_ACCT_LIMIT_MAX             0x7fffffffu /* a larger long or short limit is refused */
#define PTR_ACCT_WORD_FLAGS            4
#define PTR_ACCT_MODE_REJECT_MESSAGE   0x00000001u
#define PTR_ACCT_CONFIGURED            0x00010000u

/* Throttle update, index bit 15 selects an account bucket */
#define PTR_THR_INDEX_ACCOUNT          0x00008000u
#define PTR_THR_INDEX_ID_MASK          0x00007fffu
#define PTR_THR_WORD_MESSAGE_RATE      0 /* tokens per millisecond */
#define PTR_THR_WORD_ENTRY_RATE        1
#define PTR_THR_WORD_FLAGS             2
#define PTR_THR_ENABLED                0x00000001u

/* Market-data maximum age update, in units of the age counter */
#define PTR_MD_WORD_MAX_AGE            0
#define PTR_MD_MAX_AGE_MASK            0x7fffffffu

/* Audit ring */
#define PTR_AUDIT_CONTROL              0x100u
#define PTR_AUDIT_CONTROL_ENABLE       0x00000001u
#define PTR_AUDIT_CONTROL_ERROR        0x00000002u /* read only, any write clears it */
#define PTR_AUDIT_BASE_LOW             0x104u /* 16-byte aligned */
#define PTR_AUDIT_BASE_HIGH            0x108u
#define PTR_AUDIT_SIZE                 0x10cu /* power of two, at least 256 */
#define PTR_AUDIT_HEAD                 0x110u
#define PTR_AUDIT_TAIL                 0x114u
#define PTR_AUDIT_DROPS                0x118u

/* Statistics, 32 bits, wrapping */
#define PTR_MSG_IN                     0x200u
#define PTR_MSG_PASSED                 0x204u
#define PTR_MSG_DROPPED                0x208u
#define PTR_MSG_ABORTED                0x20cu
#define PTR_ENTRY_IN                   0x210u
#define PTR_ENTRY_REJECTED             0x214u
#define PTR_NOTICES                    0x218u
#define PTR_REPORTS_IN                 0x21cu
#define PTR_REPORTS_UNKNOWN            0x220u
#define PTR_FRAMING_ERRORS             0x224u
#define PTR_STALL_CYCLES               0x228u
#define PTR_KILLS_REFUSED              0x22cu
#define PTR_LIMITS_REFUSED             0x230u
#define PTR_FILLS_SATURATED            0x234u

/* Peek at one account and slot */
#define PTR_PEEK_ACCOUNT               0x300u
#define PTR_PEEK_INSTRUMENT            0x304u
#define PTR_PEEK_START                 0x308u
#define PTR_PEEK_STATUS                0x30cu
#define PTR_PEEK_STATUS_BUSY           0x00000001u
#define PTR_PEEK_STATUS_FOUND          0x00000002u
#define PTR_PEEK_HEADROOM_LOW          0x310u
#define PTR_PEEK_HEADROOM_HIGH         0x314u
#define PTR_PEEK_NOTIONAL_LOW          0x318u
#define PTR_PEEK_NOTIONAL_HIGH         0x31cu
#define PTR_PEEK_OPEN_LOW              0x320u
#define PTR_PEEK_OPEN_HIGH             0x324u
#define PTR_PEEK_POSITION              0x328u
#define PTR_PEEK_LIVE                  0x32cu
#define PTR_PEEK_LIVE_BID_MASK         0x0000ffffu
#define PTR_PEEK_LIVE_ASK_SHIFT        16
#define PTR_PEEK_OPEN_BUY              0x330u
#define PTR_PEEK_OPEN_SELL             0x334u
#define PTR_PEEK_VERSION               0x338u
#define PTR_PEEK_FLAGS                 0x33cu
#define PTR_PEEK_FLAGS_CLOSED          0x00000001u

/* Market-data counters, 32 bits, wrapping */
#define PTR_MD_RECORDS                 0x400u
#define PTR_MD_DROPS                   0x404u /* records for an instrument past the table */
#define PTR_MD_CLEARS                  0x408u
#define PTR_MD_REFERENCE               0x40cu /* entries rejected with REFERENCE */

/* Peek at one instrument's market-data word */
#define PTR_MD_PEEK_INSTRUMENT         0x410u
#define PTR_MD_PEEK_START              0x414u /* write only */
#define PTR_MD_PEEK_STATUS             0x418u
#define PTR_MD_PEEK_STATUS_BUSY        0x00000001u
#define PTR_MD_PEEK_STATUS_VALID       0x00000002u
#define PTR_MD_PEEK_STATUS_SATURATED   0x00000004u
#define PTR_MD_PEEK_PRICE              0x41cu /* signed */
#define PTR_MD_PEEK_AGE                0x420u
#define PTR_MD_PEEK_AGE_MASK           0x7fffffffu

/* Reason codes, message level */
#define PTR_REASON_NONE                0x00u
#define PTR_REASON_TYPE                0x01u
#define PTR_REASON_LENGTH              0x02u
#define PTR_REASON_SESSION             0x03u
#define PTR_REASON_SEQUENCE            0x04u
#define PTR_REASON_ACCOUNT             0x05u
#define PTR_REASON_KILL                0x06u
#define PTR_REASON_THROTTLE            0x07u
#define PTR_REASON_FENCE               0x08u
#define PTR_REASON_DUPLICATE           0x09u
#define PTR_REASON_UNKNOWN_ID          0x0au
#define PTR_REASON_ENTRY               0x0bu

/* Reason codes, entry level */
#define PTR_REASON_INSTRUMENT          0x10u
#define PTR_REASON_RESTRICTED          0x11u
#define PTR_REASON_CROSSED             0x12u
#define PTR_REASON_LOCKED              0x13u
#define PTR_REASON_QUANTITY            0x14u
#define PTR_REASON_COLLAR              0x15u
#define PTR_REASON_TICK                0x16u
#define PTR_REASON_NOTIONAL            0x17u
#define PTR_REASON_CAPACITY            0x18u
#define PTR_REASON_LONG                0x19u
#define PTR_REASON_SHORT               0x1au
#define PTR_REASON_GROSS               0x1bu
#define PTR_REASON_SIDE                0x1cu
#define PTR_REASON_REFERENCE           0x1du

/* Reject notice word 0, flags byte */
#define PTR_NOTICE_NEUTRALIZED         0x01u
#define PTR_NOTICE_DROPPED             0x02u
#define PTR_NOTICE_ABORTED             0x04u

#endif /* PTR_REGS_H */
