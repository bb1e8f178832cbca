# Fabric block global routing layers

# Reduce the layer adjustment from the platform's 25%
set_global_routing_layer_adjustment M2-M5 0.10
