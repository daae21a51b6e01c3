"""Reference model of Nuthatch-SLS, written from the interface specification."""

from . import fp
from .formats import (ADDR_LIMIT, FP8_CLASSES, SECTOR_BYTES, Fmt, Opcode, OutFmt, Pool, Ram, Reason, Status,
                      TableDesc, decode_row, encode_output, fp8_class, out_elem_bytes, poison_row, row_bytes,
                      sectors)
from .job import (WINDOW_BAGS, BagResult, EarlyEnd, JobModel, JobResult, StreamPacket, bag_of_position,
                  check_early_end, decode_delta, invalidated_sectors, stream_packet)
from .memory import SparseMemory
from .prefetch import MAX_COUNT, PrefetchResult, read_list, run_prefetch
from .records import (DISPATCH_REASONS, INDEX_REASONS, ROW_REASONS, VERSION, VERSION_1_0, CompletionRecord,
                      ErrorRecord, JobDesc, UpdateDesc, check_log_groups, log_group, tuser_pack, tuser_unpack)
from .update import EntryResult, Step, UpdateResult, gradient_scale, run_update, square_sum, update_step
from .watchdog import row_read_retired, stored_limit

__all__ = [
    "ADDR_LIMIT", "BagResult", "CompletionRecord", "DISPATCH_REASONS", "EarlyEnd", "ErrorRecord", "FP8_CLASSES",
    "Fmt", "INDEX_REASONS", "JobDesc", "JobModel", "JobResult", "MAX_COUNT", "Opcode", "OutFmt", "Pool",
    "PrefetchResult", "ROW_REASONS", "Ram", "Reason", "SECTOR_BYTES", "SparseMemory", "Status", "StreamPacket",
    "TableDesc", "VERSION", "VERSION_1_0", "WINDOW_BAGS", "bag_of_position", "check_early_end", "check_log_groups",
    "decode_delta", "decode_row", "encode_output", "fp", "fp8_class", "invalidated_sectors", "log_group",
    "out_elem_bytes", "poison_row", "read_list", "row_bytes", "row_read_retired", "run_prefetch", "sectors",
    "stored_limit", "stream_packet", "tuser_pack", "tuser_unpack",
    "EntryResult", "Step", "UpdateDesc", "UpdateResult", "gradient_scale", "run_update", "square_sum",
    "update_step",
]
