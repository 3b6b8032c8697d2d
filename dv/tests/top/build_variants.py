"""Small builds with override defines"""

import dataclasses

import acl_placement as placement
import apl_model as model
import route_commands as commands
import trie_image as trie

ROOT_SPAN = 256

# Each variant is the small preset with these defines, which the architecture's Build parameters allow
VARIANTS = {
    "small_vrf1024": {"APL_VRF_COUNT": 1024, "APL_NODE_DEPTH_14": 131072},
    "small_groups8": {"APL_ACL_GROUPS": 8, "APL_ECMP_MAX_BUCKETS": 256},
    "small_ext0": {"APL_EXT_DEPTH": 0},
}


def register(name):
    """Add a variant to the build tables of the model and the stimulus; returns its defines"""
    defines = VARIANTS[name]
    base = model.BUILDS["small"]
    geometry = trie.BUILDS["small"]
    vrf_count = defines.get("APL_VRF_COUNT", base.vrf_count)
    node_depth = list(geometry.node_depth)
    if "APL_NODE_DEPTH_14" in defines:
        node_depth[13] = defines["APL_NODE_DEPTH_14"]

    # Take the init sweep from the deepest table, which the root block is in every variant
    init_depth = max(base.init_depth, vrf_count * 2 * ROOT_SPAN, max(node_depth))
    model.BUILDS[name] = dataclasses.replace(
        base,
        name=name,
        vrf_count=vrf_count,
        acl_groups=defines.get("APL_ACL_GROUPS", base.acl_groups),
        ecmp_max_buckets=defines.get("APL_ECMP_MAX_BUCKETS", base.ecmp_max_buckets),
        init_depth=init_depth,
        ext_depth=defines.get("APL_EXT_DEPTH", base.ext_depth),
    )
    trie.BUILDS[name] = dataclasses.replace(geometry, vrf_count=vrf_count, node_depth=tuple(node_depth))
    placement.BUCKETS[name] = placement.BUCKETS["small"]
    commands.NODE_DEPTHS[name] = tuple(node_depth)
    commands.RESULT_DEPTHS[name] = geometry.result_depth
    return defines
