from .backbone import (
    Mark,
    MarkRule,
    SyncConfig,
    SyncModel,
    backbone_ideal_epoch_start,
    build_sync_frame,
    due_offset,
    sync_verdict,
)
from .ecc import TableProtection, WordKey
from .guard import Guard, GuardConfig
from .lnode import ProtocolMap, TransportScheduler, pack_beats
from .port import LinkInput
from .regs import REGS, RegisterMap
from .routing import EEP, EOP, RouteEntry, RouteResult, Router
from .slot import SlotConfig, SlotEngine
from .timecode import TimeCodeUnit
from .tunnel import (
    DataRecord,
    TimeCodeRecord,
    TunnelConfig,
    TunnelReceiver,
    TunnelTxChecker,
    build_frame,
    parse_frame,
)
