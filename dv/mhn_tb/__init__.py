from .apb import ApbDriver, ApbError
from .channel import ChannelBus, ChannelMonitor, ChannelSink, ChannelSource, RspInSource
from .clock_reset import ClockReset
from .config import BUILDS, current_build
from .env import MhnEnv, MhnTest, TbConfig
from .interconnect import ClusterPort, Interconnect, InterconnectConfig
from .io_port import IoMaster
from .memory import MemoryConfig, MemoryEvent, MemoryModel
from .messages import *  # noqa: F401,F403
from .pacing import Pacing
from .watchdog import Watchdog, WatchdogTimeout
