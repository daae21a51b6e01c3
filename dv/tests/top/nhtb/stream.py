"""Output stream sink: cocotbext-axi's AxiStreamSink, sampling each beat once."""

from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiStreamFrame, AxiStreamSink


class StreamSink(AxiStreamSink):
    """The stock sink reads TDATA, TKEEP and TUSER again for every byte lane,
    which on a 64-byte stream costs nearly 200 signal reads a beat. This one
    reads each signal once a beat and fills the frame the same way."""

    async def _run(self):
        frame = None
        self.active = False
        bus = self.bus
        lanes = self.byte_lanes
        clock_edge_event = RisingEdge(self.clock)
        wake_event = self.wake_event.wait()

        while True:
            pause_sample = bool(self.pause)

            await clock_edge_event

            tready_sample = bus.tready.value
            tvalid_sample = bus.tvalid.value

            if tready_sample and tvalid_sample:
                if not frame:
                    frame = AxiStreamFrame(bytearray(), [], [], [], [])
                    frame.sim_time_start = get_sim_time()
                    self.active = True

                frame.tdata.extend(int(bus.tdata.value).to_bytes(lanes, "little"))
                keep = int(bus.tkeep.value)
                frame.tkeep.extend((keep >> offset) & 1 for offset in range(lanes))
                frame.tuser.extend([int(bus.tuser.value)] * lanes)

                if bus.tlast.value:
                    frame.sim_time_end = get_sim_time()
                    self.queue_occupancy_bytes += len(frame)
                    self.queue_occupancy_frames += 1
                    self.queue.put_nowait(frame)
                    self.active_event.set()
                    frame = None
            else:
                self.active = bool(frame)

            paused = self.full() or pause_sample
            bus.tready.value = not paused

            if (not tvalid_sample or paused) and (pause_sample == bool(self.pause)):
                self.wake_event.clear()
                await wake_event
