"""Build sizes of bx_top"""

from dataclasses import asdict, dataclass

from . import regs

# Ranges of the configuration struct: (low, high, power of two)
RANGES = {
    "links": (4, 24, False),
    "crystals_per_link": (256, 8192, True),
    "window_depth": (4, 32, False),
    "tof_bins_max": (1, 41, False),
    "delay_depth": (64, 1024, True),
}


@dataclass(frozen=True)
class Build:
    """One bx_pkg::bx_cfg_t, with the sizes the bench and the model take from it."""

    links: int = 24
    crystals_per_link: int = 8192
    window_depth: int = 32
    tof_bins_max: int = 41
    delay_depth: int = 1024

    def __post_init__(self):
        for name, (low, high, power) in RANGES.items():
            value = getattr(self, name)
            if not low <= value <= high or (power and value & (value - 1)):
                raise ValueError(f"{name} {value} is outside the build range")

    @property
    def local_bits(self):
        return self.crystals_per_link.bit_length() - 1

    def sizes(self):
        """Fields named as in bx_cfg_t and in pipeline.Settings."""
        return asdict(self)

    def parameters(self):
        """tb_top parameters that give this build."""
        return {name.upper(): value for name, value in asdict(self).items()}

    def build_register(self):
        """Value of the BUILD register."""
        table = regs.register_table(self.links, self.crystals_per_link, self.window_depth, self.tof_bins_max)
        return table[regs.BUILD].reset

    def __str__(self):
        return (f"{self.links} links, {self.crystals_per_link} crystals per link, window depth "
                f"{self.window_depth}, {self.tof_bins_max} TOF bins, delay depth {self.delay_depth}")


DEFAULT = Build()
SMALL = Build(links=4)
# Its histogram cache sizes come from bx_pkg::BX_CFG_SHALLOW through the SHALLOW_BUILD parameter of tb_top
SHALLOW = Build(links=4, window_depth=4, delay_depth=128)

# 4-link builds of the top-level bench by the name a wrapper hands its tests in BX_TOP_BUILD
TOP_BUILDS = {"small": SMALL, "shallow": SHALLOW}

# Builds at the ends and middles of every range
RANGE_BUILDS = {
    "min5": Build(links=5, crystals_per_link=256, window_depth=4, tof_bins_max=1, delay_depth=64),
    "mid13": Build(links=13, crystals_per_link=1024, window_depth=12, tof_bins_max=21, delay_depth=512),
    "ends4": Build(links=4, crystals_per_link=8192, window_depth=4, tof_bins_max=41, delay_depth=64),
    "max24": DEFAULT,
}
